#!/usr/bin/env bash
# =============================================================================
# equiv_routed.sh : eqcheck of the routed netlist against the synthesized one
# =============================================================================
# Usage: tools/equiv_routed.sh ROUTED SYNTHESIZED PASSED JOB_DIR
# PASSED is the file that equiv_units.py writes when every unit of SYNTHESIZED
# is proved against the RTL. The routed netlist must come from SYNTHESIZED
# itself (the flow keeps its input as 1_2_yosys.v beside it), so that the two
# proofs chain. Registers are paired one to one. EQUIV_TOP, EQUIV_WALL,
# EQUIV_RSS_GB and EQUIV_THREADS as in equiv.sh.
set -euo pipefail

[ $# -eq 4 ] || { echo "usage: $0 ROUTED SYNTHESIZED PASSED JOB_DIR"; exit 2; }
routed=$1
synthesized=$2
passed=$3
job_dir=$4

top=${EQUIV_TOP:-rdg_top}
wall=${EQUIV_WALL:-3600}
rss_gb=${EQUIV_RSS_GB:-8}
threads=${EQUIV_THREADS:-4}
clock=${EQUIV_CLOCK:-i_clk}
template=$(dirname "$0")/equiv_routed_job.yaml.in
# shellcheck source=equiv_common.sh
source "$(dirname "$0")/equiv_common.sh"
flow_input=$(dirname "$routed")/1_2_yosys.v

command -v eqcheck >/dev/null || { echo "error: 'eqcheck' is not on PATH"; exit 1; }
for path in "$routed" "$synthesized" "$passed" "$template" "$flow_input"; do
  [ -f "$path" ] || { echo "error: $path is missing"; exit 1; }
done

# -----------------------------------------------------------------------------
# Chain to the unit proofs
# -----------------------------------------------------------------------------
digest=$(sha256sum "$synthesized" | cut -d' ' -f1)
grep -q "^sha256 $digest " "$passed" \
  || { echo "equiv: $passed does not name $synthesized as proved, run make equiv-synth"; exit 1; }
cmp -s "$flow_input" "$synthesized" \
  || { echo "equiv: $routed was laid out from another netlist than $synthesized ($flow_input differs)"; exit 1; }

# -----------------------------------------------------------------------------
# Job and verdict
# -----------------------------------------------------------------------------
rm -rf "$job_dir"
mkdir -p "$job_dir/in"
job_dir=$(realpath "$job_dir")
cp "$(realpath "$synthesized")" "$job_dir/in/synthesized.v"
cp "$(realpath "$routed")" "$job_dir/in/routed.v"

equiv_libraries
sed -e "s|@TOP@|$top|g" \
    -e "s|@LIBS@|$lib_list|" \
    -e "s|@CLOCK@|$clock|" \
    -e "s|@THREADS@|$threads|" \
    -e "s|@WALL@|$wall|" \
    -e "s|@RSS_GB@|$rss_gb|" \
    "$template" > "$job_dir/job.yaml"

equiv_run "$job_dir" "$wall" "routed $routed" "synthesized $synthesized" || exit 1
echo "equiv: PASS, the routed netlist equals the synthesized netlist, whose units equal the RTL"
