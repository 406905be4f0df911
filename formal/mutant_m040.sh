#!/usr/bin/env bash
# =============================================================================
# mutant_m040.sh : proves Stolt window mutant M040 equivalent to the RTL
# =============================================================================
# The extra loop pass of the mutant writes only past the ends of the position
# vectors. Both windows are flattened with the proof RAM model at the
# parameters of the default, noopt and layout builds and compared by Yosys
# equivalence cells.
set -euo pipefail

cd "$(dirname "$0")/.."
work=build/formal/mutant_m040
mkdir -p "$work"
# The same loop header also opens the window update, so only its first
# appearance, the one the mutant table names, may change.
awk '/for \(int p = 0; p < WIN; p\+\+\) begin/ { if (++seen == 1) sub(/p < WIN/, "p <= WIN") } { print }' \
  rtl/stolt/rdg_stolt_window.sv > "$work/rdg_stolt_window_m040.sv"
[ "$(diff rtl/stolt/rdg_stolt_window.sv "$work/rdg_stolt_window_m040.sv" | grep -c '^>')" -eq 1 ] ||
  { echo "mutant line not found"; exit 1; }
line=$(awk -F'\t' '$1 == "M040" { print $4 }' dv/mutants.tsv)
grep -n 'p <= WIN' "$work/rdg_stolt_window_m040.sv" | grep -q "^$line:" ||
  { echo "mutant line is not line $line of row M040"; exit 1; }

# The FIFO and RAM wrappers are left black boxes, the same in both copies,
# since the mutant does not touch them
cat > "$work/rdg_fifo_box.sv" <<'EOF2'
(* blackbox *)
module rdg_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 16,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_wdata,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_rdata,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);
endmodule
EOF2
cat > "$work/rdg_ram_1p_box.sv" <<'EOF2'
(* blackbox *)
module rdg_ram_1p #(
    parameter  int WIDTH         = 32,
    parameter  int DEPTH         = 256,
    parameter  int MAX_FLOP_BITS = 4096,
    parameter  bit SPLIT         = 1'b0,
    localparam int ADDR_W        = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);
endmodule
EOF2

build() {
  echo "read_slang -DSYNTHESIS --top rdg_stolt_window $3 rtl/rdg_pkg.sv rtl/stolt/rdg_stolt_pkg.sv rtl/common/rdg_common_pkg.sv $work/rdg_fifo_box.sv $work/rdg_ram_1p_box.sv $1"
  echo "hierarchy -top rdg_stolt_window"
  echo "proc; flatten; chformal -remove; memory; opt_clean; rename rdg_stolt_window $2; design -stash $2"
}
for build_params in "4 10 6" "4 10 2" "2 9 6"; do
  read -r lanes log2 win <<< "$build_params"
  params="-G NUM_LANES=$lanes -G FFT_MAX_LOG2=$log2 -G WIN=$win"
  name=lanes${lanes}_n${log2}_win${win}
  {
    build rtl/stolt/rdg_stolt_window.sv gold "$params"
    build "$work/rdg_stolt_window_m040.sv" gate "$params"
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "equiv_make gold gate equiv"
    echo "hierarchy -top equiv"
    echo "equiv_simple -seq 3"
    echo "equiv_induct -seq 3"
    echo "equiv_status -assert"
  } > "$work/equiv_$name.ys"
  yosys -q -l "$work/equiv_$name.log" "$work/equiv_$name.ys"
  grep -q 'Equivalence successfully proven' "$work/equiv_$name.log" ||
    { echo "$name: no proof"; exit 1; }
  echo "$name: equivalence proven"
done
