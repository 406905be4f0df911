# =============================================================================
# cells_per_unit.awk : cells and area per RTL unit from a gatesyn cell report
# =============================================================================
# Usage: ls rtl/*/*.sv | awk -v top=T -f tools/cells_per_unit.awk - cells.rpt
# Each module section counts its own cells only, so every module is weighted
# by the number of its instances under the top. The RAM wrappers and FIFOs of
# rtl/common count towards the unit that instantiates them.

FNR == NR {
  count = split($0, path, "/")
  sub(/\.sv$/, "", path[count])
  unit_of[path[count]] = path[count - 1]
  next
}

/^=== .* ===$/ {
  module = $2
  in_children = 0
  next
}

module != "" && $NF == "cells" && $3 == "cells" {
  cells[module] = $1
  area[module] = $2
}

module != "" && $NF == "submodules" {
  in_children = 1
  next
}

module != "" && !in_children && $NF ~ /^RM_IHPSG13_/ {
  macros[module] += $1
}

in_children && $2 == "-" && NF == 3 {
  children[module] = children[module] " " $3
  instances[module, $3] = $1
}

/Chip area for module/ {
  in_children = 0
}

function walk(name, weight, parent,    list, n, i, unit) {
  unit = name
  sub(/\$[0-9]+$/, "", unit)
  sub(/__[0-9a-f]+$/, "", unit)
  unit = (unit in unit_of) ? unit_of[unit] : unit
  if (unit == "common" && parent != "") {
    unit = parent
  }
  unit_cells[unit] += weight * cells[name]
  unit_area[unit] += weight * area[name]
  unit_macros[unit] += weight * macros[name]
  n = split(children[name], list, " ")
  for (i = 1; i <= n; i++) {
    walk(list[i], weight * instances[name, list[i]], unit)
  }
}

END {
  if (!(top in cells)) {
    print "cells_per_unit: no section for top " top > "/dev/stderr"
    exit 1
  }
  walk(top, 1, "")
  printf "%-16s %9s %16s %7s\n", "unit", "cells", "area (um2)", "macros"
  for (name in unit_cells) {
    printf "%-16s %9d %16.1f %7d\n", name, unit_cells[name], unit_area[name], unit_macros[name] | "sort"
    total_cells += unit_cells[name]
    total_area += unit_area[name]
    total_macros += unit_macros[name]
  }
  close("sort")
  printf "%-16s %9d %16.1f %7d\n", "total", total_cells, total_area, total_macros
}
