#!/usr/bin/env bash
# =============================================================================
# draw_mutants.sh : draw one-line RTL faults into the table
# =============================================================================
# Usage: scripts/draw_mutants.sh <unit> <count> <test> [<file>[:<lines>]...]
# Lines are drawn once with a fixed random source, half of them from control
# logic, and appended to the mutant table with their test. Without files the
# draw takes every RTL file of a unit that has no rows yet. With files it takes
# the named files only, or the listed lines of a file (<lines> as 12,40-55),
# leaves out lines that already hold a row and is recorded in the table, so
# the same selection is never drawn twice.
set -euo pipefail

unit=$1
count=$2
test_name=$3
shift 3
rtl_root=${RTL_ROOT:-rtl}
table=${MUTANT_TABLE:-dv/mutants.tsv}

# -----------------------------------------------------------------------------
# Selection: files and their line ranges
# -----------------------------------------------------------------------------
shopt -s nullglob
files=()
ranges=()
if [ $# -eq 0 ]; then
  files=("$rtl_root/$unit"/*.sv)
  [ ${#files[@]} -gt 0 ] || { echo "error: no RTL files in $rtl_root/$unit"; exit 1; }
else
  for spec in "$@"; do
    file=${spec%%:*}
    lines=""
    [ "$file" = "$spec" ] || lines=${spec#*:}
    [ -f "$file" ] || { echo "error: $file is missing"; exit 1; }
    [[ -z $lines || $lines =~ ^[0-9]+(-[0-9]+)?(,[0-9]+(-[0-9]+)?)*$ ]] ||
      { echo "error: cannot parse the lines of $spec"; exit 1; }
    files+=("$file")
    ranges+=("$file${lines:+:$lines}")
  done
fi

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs. Each row is a one-line fault that the mutant runner"
    echo "# applies to a copy of the tree, never to the design. Rows are only added;"
    echo "# a row leaves only if it does not build or its line is gone."
    printf 'id\tunit\tfile\tline\told\tnew\ttest\twaiver\n'
  } > "$table"
fi
if [ ${#ranges[@]} -eq 0 ]; then
  if awk -F'\t' -v u="$unit" '$2 == u { found = 1 } END { exit !found }' "$table"; then
    echo "error: $table already holds rows of unit $unit"
    exit 1
  fi
  seed_key=$unit
else
  seed_key="$unit ${ranges[*]}"
  record="# Drawn from $seed_key:"
  if awk -v r="$record" 'index($0, r) == 1 { found = 1 } END { exit !found }' "$table"; then
    echo "error: $table already records a draw from $seed_key"
    exit 1
  fi
fi

# -----------------------------------------------------------------------------
# Candidate lines: file, line, class (control or data), text
# -----------------------------------------------------------------------------
candidates=$(awk -v q="'" '
  function words(s, w,    n) {
    n = 0
    s = " " s " "
    while (match(s, "[^A-Za-z0-9_]" w "[^A-Za-z0-9_]")) {
      n++
      s = substr(s, RSTART + RLENGTH - 1)
    }
    return n
  }
  FNR == 1 { in_block = 0; depth = 0; checks = 0; in_assert = 0 }
  /^[[:space:]]*\/\/ Assertions/ { checks = 1 }
  /^[[:space:]]*always_(ff|comb)/ { in_block = 1; depth = 0 }
  {
    text = $0
    sub(/\/\/.*$/, "", text)
    sub(/^[[:space:]]+/, "", text)
    sub(/[[:space:]]+$/, "", text)
    if (text ~ /assert property/) in_assert = 1
    skip = checks || in_assert || text == "" || index($0, "\t") ||
      text ~ /\$error|\$display|\$fatal/ ||
      text ~ /^(localparam|parameter|logic|input|output|module|import|typedef|genvar)[[:space:]]/
    literal = q "\\([0-9]+\\)|" q "d[0-9]+|1" q "b[01]"
    if (!skip && (text ~ /==|!=|&&|\|\||[ ][&|+<>-][ ]|^(end else )?if \(.*\) begin$/ || text ~ literal)) {
      class = (in_block && text ~ /^(end else )?if \(|case|_nxt|state|_en|valid|ready|count|ptr|pending|busy|done/) ? "control" : "data"
      printf "%s\t%d\t%s\t%s\n", FILENAME, FNR, class, text
    }
    if (in_assert && text ~ /;$/) in_assert = 0
    if (in_block) {
      opens = words(text, "begin")
      closes = words(text, "end")
      depth += opens - closes
      if (depth <= 0 && (opens || closes)) in_block = 0
    }
  }' "${files[@]}")

# A file selection keeps only its listed lines and the lines without a row
if [ ${#ranges[@]} -gt 0 ]; then
  candidates=$(awk -F'\t' -v specs="${ranges[*]}" '
    BEGIN {
      n = split(specs, spec, " ")
      for (i = 1; i <= n; i++) {
        split(spec[i], part, ":")
        if (part[2] == "") { whole[part[1]] = 1; continue }
        m = split(part[2], piece, ",")
        for (j = 1; j <= m; j++) {
          if (split(piece[j], bound, "-") == 1) bound[2] = bound[1]
          for (k = bound[1] + 0; k <= bound[2] + 0; k++) listed[part[1], k] = 1
        }
      }
    }
    NR == FNR { if ($1 ~ /^M[0-9]+$/) taken[$3, $4] = 1; next }
    (whole[$1] || listed[$1, $2]) && !taken[$1, $2]
  ' "$table" - <<< "$candidates")
fi

# A class with too few lines leaves the rest of the count to the other
available() { grep -cP "\t$1\t" <<< "$candidates" || true; }
control_count=$(( (count + 1) / 2 ))
control_lines=$(available control)
data_lines=$(available data)
[ "$control_count" -le "$control_lines" ] || control_count=$control_lines
data_count=$(( count - control_count ))
if [ "$data_count" -gt "$data_lines" ]; then
  data_count=$data_lines
  control_count=$(( count - data_count ))
fi
pick() {
  grep -P "\t$1\t" <<< "$candidates" | shuf --random-source=<(yes "ridgeline-$seed_key-$1") -n "$2" || true
}
drawn=$( (pick control "$control_count"; pick data "$data_count") | grep . || true)
[ "$(grep -c . <<< "$drawn")" -eq "$count" ] || { echo "error: too few candidate lines for $seed_key"; exit 1; }
[ ${#ranges[@]} -eq 0 ] || echo "$record count $count, test $test_name" >> "$table"

# -----------------------------------------------------------------------------
# Fault per line from the fixed operator list
# -----------------------------------------------------------------------------
last=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
while IFS=$'\t' read -r file line class text; do
  last=$((last + 1))
  new=$(LINE="$line" TEXT="$text" awk -v q="'" 'BEGIN {
    t = ENVIRON["TEXT"]
    n = split("== != && || & | + - < > b1 b0 const if", op, " ")
    for (i = 1; i <= n; i++) {
      o = op[i]
      r = ""
      if (o == "==" && index(t, "==")) r = "!="
      else if (o == "!=" && index(t, "!=")) r = "=="
      else if (o == "&&" && index(t, "&&")) r = "||"
      else if (o == "||" && index(t, "||")) r = "&&"
      else if (o ~ /^[&|+<>-]$/ && index(t, " " o " ")) {
        r = (o == "&") ? "|" : (o == "|") ? "&" : (o == "+") ? "-" : (o == "-") ? "+" : (o == "<") ? "<=" : ">="
        o = " " o " "
        r = " " r " "
      }
      else if (o == "b1" && index(t, "1" q "b1")) { o = "1" q "b1"; r = "1" q "b0" }
      else if (o == "b0" && index(t, "1" q "b0")) { o = "1" q "b0"; r = "1" q "b1" }
      else if (o == "const" && match(t, q "\\([0-9]+\\)|" q "d[0-9]+")) {
        o = substr(t, RSTART, RLENGTH)
        number = o
        gsub(/[^0-9]/, "", number)
        r = o
        sub(number, number + 1, r)
      }
      else if (o == "if" && t ~ /^(end else )?if \(.*\) begin$/) {
        head = (t ~ /^end else /) ? "end else if (" : "if ("
        o = t
        r = head "!(" substr(t, length(head) + 1, length(t) - length(head) - 7) ")) begin"
      }
      if (r != "") { count++; from[count] = o; to[count] = r }
    }
    k = (ENVIRON["LINE"] % count) + 1
    p = index(t, from[k])
    print substr(t, 1, p - 1) to[k] substr(t, p + length(from[k]))
  }')
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$last" "$unit" "$file" "$line" "$text" "$new" "$test_name" >> "$table"
  echo "M$(printf %03d $last) $class $file:$line"
done <<< "$drawn"
