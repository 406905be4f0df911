#!/usr/bin/env bash
# =============================================================================
# mutant_m035.sh : proves health statistics mutant M035 equivalent to the RTL
# =============================================================================
# The mutant shifts ones instead of zeros into the reference ref_a_r. The RTL
# and the mutant run side by side in rdg_health_stats_m035_fv on the same free
# inputs, reset included, from one power-up state, and SymbiYosys proves by
# k-induction at depth 2 that the ports and every other register agree and
# that, during a walk, ref_a_r agrees above its lowest step_r bits. Run with
# the argument "visible", where both copies also compare against the lowest
# bit of ref_a_r, the flow fails in the base case as it must.
set -euo pipefail

cd "$(dirname "$0")/.."
variant=${1:-}
case $variant in
  "" | visible) ;;
  *) echo "usage: $0 [visible]"; exit 2 ;;
esac
work=build/formal/mutant_m035${variant:+_$variant}
depth=2
rm -rf "$work"
mkdir -p "$work"

# Both copies leave out the concurrent assertions, because several of them
# check the inputs, which are free here.
strip_assertions() {
  awk '/^  \/\/ Assertions/ { skip = 1 } /^endmodule/ { skip = 0 } !skip' "$1"
}
strip_assertions rtl/health/rdg_health_stats.sv > "$work/rdg_health_stats.sv"
line=$(awk -F'\t' '$1 == "M035" { print $4 }' dv/mutants.tsv)
[ -n "$line" ] || { echo "row M035 not found in dv/mutants.tsv"; exit 1; }
sed -e "${line}"'s/ref_a_r <= {ref_a_r\[ENERGY_W-2:0\], 1'"'"'b0};/ref_a_r <= {ref_a_r[ENERGY_W-2:0], 1'"'"'b1};/' \
  -e 's/^module rdg_health_stats$/module rdg_health_stats_m035/' \
  "$work/rdg_health_stats.sv" > "$work/rdg_health_stats_m035.sv"
[ "$(diff "$work/rdg_health_stats.sv" "$work/rdg_health_stats_m035.sv" | grep -c '^>')" -eq 2 ] ||
  { echo "mutant line not found"; exit 1; }

# Compare against the lowest bit, the one just shifted in, in both copies
if [ "$variant" = visible ]; then
  depth=6
  for file in "$work/rdg_health_stats.sv" "$work/rdg_health_stats_m035.sv"; do
    sed -i '/^          \(less\|more\)_a_r\[c\] <= /s/ref_a_r\[ENERGY_W-1\]/ref_a_r[0]/' "$file"
    [ "$(grep -c 'ref_a_r\[0\];' "$file")" -eq 2 ] || { echo "compare lines not found"; exit 1; }
  done
fi

# Proof job. Bitwuzla is used because Yices did not close the induction
# step of the write-side miter in ten minutes.
root=$PWD
sources="rdg_pkg.sv rdg_afe_pkg.sv rdg_health_pkg.sv rdg_health_stats.sv rdg_health_stats_m035.sv
  rdg_health_stats_m035_fv.sv"
cat > "$work/miter.sby" <<SBY
[options]
mode prove
depth $depth

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top rdg_health_stats_m035_fv $(echo $sources)
prep -flatten -top rdg_health_stats_m035_fv
memory_map
opt -fast

[files]
$root/rtl/rdg_pkg.sv
$root/rtl/afe/rdg_afe_pkg.sv
$root/rtl/health/rdg_health_pkg.sv
$root/$work/rdg_health_stats.sv
$root/$work/rdg_health_stats_m035.sv
$root/formal/rdg_health_stats_m035_fv.sv
SBY

status=0
sby -f "$work/miter.sby" > "$work/sby.log" 2>&1 || status=$?
grep -E 'summary:|DONE' "$work/sby.log" | sed 's/^SBY [0-9:]* //'
[ "$status" -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$work/sby.log" &&
  grep -q 'successful proof by k-induction' "$work/sby.log" ||
  { echo "M035 not proved equivalent (depth $depth), see $work/sby.log"; exit 1; }
echo "M035 proved equivalent by k-induction at depth $depth"
