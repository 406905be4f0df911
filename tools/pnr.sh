#!/usr/bin/env bash
# =============================================================================
# pnr.sh : laypnr under OpenROAD-flow-scripts for one config.mk
# =============================================================================
# Usage: tools/pnr.sh <config.mk> <netlist> <work folder> [flow target ...]
set -euo pipefail

tools=$(dirname "$(realpath "$0")")
config=$(realpath "$1")
netlist=$(realpath "$2")
work=$3
shift 3
targets=("$@")

: "${FLOW_HOME:=/opt/orfs/flow}"
: "${PNR_CORES:=4}"
router=$(command -v laypnr) || { echo "error: router 'laypnr' is not on PATH"; exit 1; }
[ -f "$FLOW_HOME/Makefile" ] || { echo "error: no flow at FLOW_HOME=$FLOW_HOME"; exit 1; }
[ -f "$config" ] || { echo "error: config $config is missing"; exit 1; }
[ -f "$netlist" ] || { echo "error: netlist $netlist is missing"; exit 1; }

mkdir -p "$work"
work=$(realpath "$work")
results=$work/results/ihp-sg13g2/rdg_top/base

# The flow copies the netlist again on every call unless its copies are marked
# old, and a copy of the same netlist would redo every stage.
keep=()
if [ -f "$results/1_2_yosys.v" ] && [ -f "$results/1_2_yosys.sdc" ] \
   && cmp -s "$netlist" "$results/1_2_yosys.v"; then
  keep=(-o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")
fi

# The tree limits skew to 10% of the period unless told. The first layout came
# out with 2 ns of skew, and hold repair then added a fifth of the cells.
cd "$work"
exec make -f "$FLOW_HOME/Makefile" "${keep[@]}" \
  DESIGN_CONFIG="$config" WORK_HOME="$work" FLOW_HOME="$FLOW_HOME" \
  OPENROAD_EXE="$router" NUM_CORES="$PNR_CORES" \
  SYNTH_NETLIST_FILES="$netlist" \
  CTS_ARGS="-sink_clustering_enable -repair_clock_nets -max_skew 0.4" \
  PRE_FILLCELL_TCL="$tools/pnr_post_route.tcl" \
  "${targets[@]}"
