#!/usr/bin/env bash
# =============================================================================
# mutant_m045.sh : proves impulse median mutant M045 equivalent to the RTL
# =============================================================================
# The mutant takes pair_high_s2_r also when it equals low, where both choices
# are the same value. The detector has no parameters and reads only package
# constants, so the default and layout builds elaborate the same netlist and
# one proof covers both. Every flip-flop of the RTL and of the mutant is cut
# into an input and an output, and a SAT miter proves that the outputs and
# the next state agree for every input and every state. With the argument
# "control" the mutant line takes the larger of the two values instead, and
# the flow must then fail.
#
# The cut is used instead of equivalence cells because equiv_simple did not
# finish the prediction sums of the two copies in ten minutes, while the
# miter merges the identical logic before the SAT call.
set -euo pipefail

cd "$(dirname "$0")/.."
variant=${1:-}
case $variant in
  "")      replacement='(pair_high_s2_r[lane] <= low) ? pair_high_s2_r[lane] : low;' ;;
  control) replacement='(pair_high_s2_r[lane] < low) ? low : pair_high_s2_r[lane];' ;;
  *)       echo "usage: $0 [control]"; exit 2 ;;
esac
work=build/formal/mutant_m045${variant:+_$variant}
rm -rf "$work"
mkdir -p "$work"

# Both copies leave out the concurrent assertions, which the Yosys front end
# does not read.
strip_assertions() {
  awk '/^  \/\/ Assertions/ { skip = 1 } /^endmodule/ { skip = 0 } !skip' "$1"
}
strip_assertions rtl/health/rdg_health_impulse.sv > "$work/rdg_health_impulse.sv"
if grep -q 'assert property' "$work/rdg_health_impulse.sv"; then
  echo "assertions left in the copy"
  exit 1
fi

# Mutant copy
line=$(awk -F'\t' '$1 == "M045" { print $4 }' dv/mutants.tsv)
[ -n "$line" ] || { echo "row M045 not found in dv/mutants.tsv"; exit 1; }
REPLACEMENT=$replacement awk -v n="$line" '
  FNR == n {
    old = "(pair_high_s2_r[lane] < low) ? pair_high_s2_r[lane] : low;"
    at = index($0, old)
    if (at > 0) $0 = substr($0, 1, at - 1) ENVIRON["REPLACEMENT"] substr($0, at + length(old))
  }
  { print }' "$work/rdg_health_impulse.sv" > "$work/rdg_health_impulse_m045.sv"
[ "$(diff "$work/rdg_health_impulse.sv" "$work/rdg_health_impulse_m045.sv" | grep -c '^>')" -eq 1 ] ||
  { echo "mutant line $line not found"; exit 1; }

# Netlists with the flip-flops cut open
# Each copy is elaborated in its own Yosys run, so the generated names of the
# two netlists, and with them the names of the cut ports, are the same.
packages="rtl/rdg_pkg.sv rtl/afe/rdg_afe_pkg.sv rtl/ddc/rdg_ddc_pkg.sv rtl/health/rdg_health_pkg.sv"
for copy in gold gate; do
  source_file=$work/rdg_health_impulse.sv
  [ $copy = gate ] && source_file=$work/rdg_health_impulse_m045.sv
  {
    echo "read_slang -DSYNTHESIS --top rdg_health_impulse $packages $source_file"
    echo "hierarchy -top rdg_health_impulse"
    echo "proc; flatten; chformal -remove; memory; opt_clean"
    echo "expose -evert-dff; opt_clean"
    echo "select -assert-none t:\$*dff* t:\$*latch* t:\$mem*"
    echo "rename rdg_health_impulse $copy"
    echo "write_rtlil $work/$copy.il"
  } > "$work/$copy.ys"
  yosys -q -l "$work/$copy.log" "$work/$copy.ys" > /dev/null 2>&1 &
done
wait -n || { echo "netlist failed (see $work/gold.log, $work/gate.log)"; exit 1; }
wait -n || { echo "netlist failed (see $work/gold.log, $work/gate.log)"; exit 1; }

# Miter
{
  echo "read_rtlil $work/gold.il"
  echo "read_rtlil $work/gate.il"
  echo "miter -equiv -flatten -make_assert gold gate miter"
  echo "hierarchy -top miter"
  echo "opt -full"
  echo "select -assert-none t:\$*dff* t:\$*latch* t:\$mem*"
  echo "sat -verify -prove-asserts"
} > "$work/miter.ys"
status=0
yosys -q -l "$work/miter.log" "$work/miter.ys" > /dev/null 2>&1 || status=$?

# Proof, or its expected failure for the control edit
if [ "$variant" = control ]; then
  if [ $status -ne 0 ] && grep -q 'SAT proof finished - model found: FAIL!' "$work/miter.log"; then
    echo "control edit: counterexample found, as expected"
    exit 0
  fi
  echo "control edit: the flow did not report the difference (see $work/miter.log)"
  exit 1
fi
if [ $status -eq 0 ] && grep -q 'SAT proof finished - no model found: SUCCESS!' "$work/miter.log"; then
  echo "equivalence proven"
else
  echo "no proof (see $work/miter.log)"
  exit 1
fi
