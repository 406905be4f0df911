#!/usr/bin/env bash
# =============================================================================
# mutant_m025.sh : proves compounder mutant M025 equivalent to the RTL
# =============================================================================
# The extra loop pass of the mutant reads past the end of its arrays and
# writes only outside them. Both compounders are flattened with the proof RAM
# model and a copy of the FIFO without its concurrent assertions, which Yosys
# cannot read, and are compared by Yosys equivalence cells.
set -euo pipefail

cd "$(dirname "$0")/.."
work=build/formal/mutant_m025
mkdir -p "$work"
# The same loop header also opens the adder's register loop, so only its
# second appearance, the one the mutant table names, is changed.
awk '/for \(int part = 0; part < 2 \* QUAD_ROWS; part\+\+\) begin/ {
       if (++seen == 2) sub(/part < 2/, "part <= 2")
     } { print }' rtl/comp/rdg_compounder.sv > "$work/rdg_compounder_m025.sv"
[ "$(diff rtl/comp/rdg_compounder.sv "$work/rdg_compounder_m025.sv" | grep -c '^>')" -eq 1 ] ||
  { echo "mutant line not found"; exit 1; }
awk '/^[[:space:]]*a_[a-z0-9_]+ :$/ { skip = 1 } !skip { print } skip && /else \$error/ { skip = 0 }' \
  rtl/common/rdg_fifo.sv > "$work/rdg_fifo.sv"
! grep -q 'assert property' "$work/rdg_fifo.sv" || { echo "an assertion of the FIFO is left"; exit 1; }

# The RAM wrapper is left a black box, the same in both copies, since the
# mutant does not touch it
cat > "$work/rdg_ram_2p_box.sv" <<'EOF2'
(* blackbox *)
module rdg_ram_2p #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rdata
);
endmodule
EOF2

sources="rtl/rdg_pkg.sv rtl/common/rdg_common_pkg.sv rtl/engine/rdg_engine_pkg.sv rtl/comp/rdg_comp_pkg.sv
  rtl/comp/rdg_log_rom.sv rtl/comp/rdg_cordic.sv rtl/comp/rdg_detect.sv rtl/comp/rdg_comp_quad.sv
  rtl/comp/rdg_comp_rd.sv rtl/comp/rdg_comp_pack.sv rtl/comp/rdg_comp_wr.sv $work/rdg_ram_2p_box.sv
  $work/rdg_fifo.sv"
build() {
  echo "read_slang -DSYNTHESIS -DFORMAL --top rdg_compounder" $sources "$1"
  echo "hierarchy -top rdg_compounder"
  echo "proc; flatten; memory; opt_clean; rename rdg_compounder $2; design -stash $2"
}
{
  build rtl/comp/rdg_compounder.sv gold
  build "$work/rdg_compounder_m025.sv" gate
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "equiv_make gold gate equiv"
  echo "hierarchy -top equiv"
  echo "equiv_simple -seq 3"
  echo "equiv_induct -seq 3"
  echo "equiv_status -assert"
} > "$work/equiv.ys"
yosys -q -l "$work/equiv.log" "$work/equiv.ys"
grep 'Equivalence successfully proven' "$work/equiv.log"
