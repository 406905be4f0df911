#!/usr/bin/env bash
# =============================================================================
# mutant_m018.sh : proves write-side mutant M018 equivalent to the RTL
# =============================================================================
# The mutant resets act_fault_r to 1. The RTL and the mutant run side by side
# in rdg_axi_wr_m018_fv on the same free inputs, reset included, from one
# power-up state, and SymbiYosys proves by k-induction at depth 2 that the
# ports and every other register agree and that act_fault_r agrees whenever
# act_valid_r is set. Run with the argument "visible", where both copies also
# let act_fault_r raise W ready without a selected burst, the flow fails at
# step 1 as it must.
set -euo pipefail

cd "$(dirname "$0")/.."
variant=${1:-}
case $variant in
  "" | visible) ;;
  *) echo "usage: $0 [visible]"; exit 2 ;;
esac
work=build/formal/mutant_m018${variant:+_$variant}
depth=2
rm -rf "$work"
mkdir -p "$work"

# Both copies leave out the concurrent assertions, because several of them
# check the client inputs, which are free here.
strip_assertions() {
  awk '/^  \/\/ Assertions/ { skip = 1 } /^endmodule/ { skip = 0 } !skip' "$1"
}
strip_assertions rtl/common/rdg_fifo.sv > "$work/rdg_fifo.sv"
strip_assertions rtl/axi/rdg_axi_wr.sv > "$work/rdg_axi_wr.sv"
line=$(awk -F'\t' '$1 == "M018" { print $4 }' dv/mutants.tsv)
[ -n "$line" ] || { echo "row M018 not found in dv/mutants.tsv"; exit 1; }
sed -e "${line}"'s/act_fault_r  <= 1'"'"'b0;/act_fault_r  <= 1'"'"'b1;/' \
  -e 's/^module rdg_axi_wr$/module rdg_axi_wr_m018/' \
  "$work/rdg_axi_wr.sv" > "$work/rdg_axi_wr_m018.sv"
[ "$(diff "$work/rdg_axi_wr.sv" "$work/rdg_axi_wr_m018.sv" | grep -c '^>')" -eq 2 ] ||
  { echo "mutant line not found"; exit 1; }

# Path from act_fault_r to the W ready, in both copies
if [ "$variant" = visible ]; then
  for file in "$work/rdg_axi_wr.sv" "$work/rdg_axi_wr_m018.sv"; do
    sed -i 's/assign w_take    = i_rst_n \&\& act_valid_r \&\&/assign w_take    = i_rst_n \&\& (act_valid_r || act_fault_r) \&\&/' "$file"
    grep -q '(act_valid_r || act_fault_r)' "$file" || { echo "W ready line not found"; exit 1; }
  done
fi

# Proof job. Bitwuzla closes the induction step in seconds, where Yices
# had not finished it after ten minutes.
root=$PWD
sources="rdg_pkg.sv rdg_axi_pkg.sv rdg_common_pkg.sv rdg_fifo.sv rdg_axi_wr.sv rdg_axi_wr_m018.sv
  rdg_axi_wr_m018_fv.sv"
cat > "$work/miter.sby" <<EOF
[options]
mode prove
depth $depth

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top rdg_axi_wr_m018_fv $(echo $sources)
prep -flatten -top rdg_axi_wr_m018_fv
memory_map
opt -fast

[files]
$root/rtl/rdg_pkg.sv
$root/rtl/axi/rdg_axi_pkg.sv
$root/rtl/common/rdg_common_pkg.sv
$root/$work/rdg_fifo.sv
$root/$work/rdg_axi_wr.sv
$root/$work/rdg_axi_wr_m018.sv
$root/formal/rdg_axi_wr_m018_fv.sv
EOF

status=0
sby -f "$work/miter.sby" > "$work/sby.log" 2>&1 || status=$?
grep -E 'summary:|DONE' "$work/sby.log" | sed 's/^SBY [0-9:]* //'
[ "$status" -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$work/sby.log" &&
  grep -q 'successful proof by k-induction' "$work/sby.log" ||
  { echo "M018 not proved equivalent (depth $depth), see $work/sby.log"; exit 1; }
echo "M018 proved equivalent by k-induction at depth $depth"
