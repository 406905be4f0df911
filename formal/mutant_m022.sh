#!/usr/bin/env bash
# =============================================================================
# mutant_m022.sh : proves square-root mutant M022 equivalent to the RTL
# =============================================================================
# Both netlists are built at the parameters the Stolt lane uses (IN_W 50,
# ITER_PER_STAGE 1) and compared by Yosys equivalence cells.
set -euo pipefail

cd "$(dirname "$0")/.."
work=build/formal/mutant_m022
mkdir -p "$work"
sed 's/if (s \* ITER_PER_STAGE + k < OUT_W) begin/if (s * ITER_PER_STAGE - k < OUT_W) begin/' \
  rtl/stolt/rdg_sqrt.sv > "$work/rdg_sqrt_m022.sv"
! cmp -s rtl/stolt/rdg_sqrt.sv "$work/rdg_sqrt_m022.sv" || { echo "mutant line not found"; exit 1; }

build() {
  echo "read_slang -DSYNTHESIS --top rdg_sqrt -G IN_W=50 -G ITER_PER_STAGE=1 rtl/rdg_pkg.sv $1"
  echo "proc; memory; opt_clean; rename rdg_sqrt $2; design -stash $2"
}
{
  build rtl/stolt/rdg_sqrt.sv gold
  build "$work/rdg_sqrt_m022.sv" gate
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "equiv_make gold gate equiv"
  echo "hierarchy -top equiv"
  echo "equiv_simple"
  echo "equiv_status -assert"
} > "$work/equiv.ys"
yosys -q -l "$work/equiv.log" "$work/equiv.ys"
grep 'Equivalence successfully proven' "$work/equiv.log"
