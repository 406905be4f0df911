#!/usr/bin/env bash
# =============================================================================
# mutant_m052.sh : proves statistics mutant M052 equivalent to the RTL
# =============================================================================
# The mutant sets the lowest bit of the hot limit's carry word below the
# ratio's fraction, which the shift right by RATIO_FRAC drops. Both netlists
# are compared by Yosys equivalence cells.
set -euo pipefail

cd "$(dirname "$0")/.."
work=build/formal/mutant_m052
mkdir -p "$work"
# Both copies leave out the concurrent assertions, which the proof reader
# does not take.
awk '/^  \/\/ Assertions/ { skip = 1 } /^endmodule/ { skip = 0 } !skip' \
  rtl/health/rdg_health_stats.sv > "$work/rdg_health_stats.sv"
rtl=$work/rdg_health_stats.sv
old="assign hot_carry = REF_W'({prod_hot_r.carry, RATIO_W'(0)} >> RATIO_FRAC);"
new="assign hot_carry = REF_W'({prod_hot_r.carry, RATIO_W'(1)} >> RATIO_FRAC);"
OLD="$old" NEW="$new" awk '{
    line = $0
    text = line
    sub(/^[[:space:]]*/, "", text)
    if (text == ENVIRON["OLD"]) { sub(/RATIO_W.\(0\)/, "RATIO_W'"'"'(1)", line); found++ }
    print line
  } END { exit found != 1 }' "$rtl" > "$work/rdg_health_stats_m052.sv" || { echo "mutant line not found"; exit 1; }
grep -qF "$new" "$work/rdg_health_stats_m052.sv" || { echo "mutant line not applied"; exit 1; }

packages="rtl/rdg_pkg.sv rtl/afe/rdg_afe_pkg.sv rtl/health/rdg_health_pkg.sv"
build() {
  echo "read_slang -DSYNTHESIS --top rdg_health_stats $packages $1"
  echo "proc; memory; opt_clean; rename rdg_health_stats $2; design -stash $2"
}
{
  build "$rtl" gold
  build "$work/rdg_health_stats_m052.sv" gate
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "equiv_make gold gate equiv"
  echo "hierarchy -top equiv"
  echo "equiv_struct"
  echo "equiv_simple"
  echo "equiv_status -assert"
} > "$work/equiv.ys"
yosys -q -l "$work/equiv.log" "$work/equiv.ys"
grep 'Equivalence successfully proven' "$work/equiv.log"
