#!/usr/bin/env bash
# =============================================================================
# equiv.sh : eqcheck of one netlist module against its RTL
# =============================================================================
# Usage: tools/equiv.sh TOP FILE_LIST NETLIST JOB_DIR [NAME=VALUE..]
# The NAME=VALUE words are the parameters of TOP. EQUIV_NETLIST_TOP names the
# module of the netlist (TOP by default), EQUIV_BOXES the modules that both
# sides keep as black boxes (named by their parameters, as the flow writes
# them), and EQUIV_RESET the reset port (empty for none).
# EQUIV_WALL (seconds), EQUIV_RSS_GB and EQUIV_THREADS bound the search. Only
# exit status 0 of eqcheck passes; a difference, no answer, a time-out or a
# refused input fails the step.
set -euo pipefail

[ $# -ge 4 ] || { echo "usage: $0 TOP FILE_LIST NETLIST JOB_DIR [NAME=VALUE..]"; exit 2; }
top=$1
file_list=$2
netlist=$3
job_dir=$4
shift 4
parameters=("$@")

netlist_top=${EQUIV_NETLIST_TOP:-$top}
read -r -a boxes <<< "${EQUIV_BOXES:-}"
wall=${EQUIV_WALL:-7200}
rss_gb=${EQUIV_RSS_GB:-6}
threads=${EQUIV_THREADS:-4}
clock=${EQUIV_CLOCK:-i_clk}
reset=${EQUIV_RESET-i_rst_n}
reset_cycles=${EQUIV_RESET_CYCLES:-2}
template=$(dirname "$0")/equiv_job.yaml.in
# shellcheck source=equiv_common.sh
source "$(dirname "$0")/equiv_common.sh"

for tool in gatesyn eqcheck; do
  command -v $tool >/dev/null || { echo "error: '$tool' is not on PATH"; exit 1; }
done
for path in "$file_list" "$netlist" "$template"; do
  [ -f "$path" ] || { echo "error: $path is missing"; exit 1; }
done

# -----------------------------------------------------------------------------
# Inputs one folder below the job folder
# -----------------------------------------------------------------------------
# eqcheck refuses inputs in its working folder and paths through a symbolic
# link, so the job runs in the resolved folder on a copy of the netlist.
rm -rf "$job_dir"
mkdir -p "$job_dir/in"
job_dir=$(realpath "$job_dir")
cp "$(realpath "$netlist")" "$job_dir/in/netlist.v"

equiv_libraries

# -----------------------------------------------------------------------------
# Reference
# -----------------------------------------------------------------------------
ref_options=(--top "$top" --findings "$job_dir/in/findings.txt" -o "$job_dir/in/ref.v")
for lib in "${libs[@]}"; do
  ref_options+=(--lib "$lib")
done
for box in "${boxes[@]}"; do
  ref_options+=(--blackbox "$box")
done
if [ ${#boxes[@]} -gt 0 ]; then
  ref_options+=(--boxes-by-parameters)
fi
for parameter in "${parameters[@]}"; do
  ref_options+=(-G "$parameter")
done
gatesyn ref "${ref_options[@]}" -f "$file_list" > "$job_dir/ref.log" 2>&1 \
  || { tail -20 "$job_dir/ref.log"; echo "equiv: the reference was not written, see $job_dir/ref.log"; exit 1; }
if grep -q '^stop' "$job_dir/in/findings.txt"; then
  echo "equiv: the reference stopped, see $job_dir/in/findings.txt"
  exit 1
fi

# -----------------------------------------------------------------------------
# Job and verdict
# -----------------------------------------------------------------------------
# A module without the reset port (a datapath lane) is compared from any
# power-up state
no_reset=()
if [ -z "$reset" ]; then
  no_reset=(-e '/^reset/d')
fi
sed "${no_reset[@]}" \
    -e "s|@TOP@|$top|g" \
    -e "s|@NETLIST_TOP@|$netlist_top|g" \
    -e "s|@LIBS@|$lib_list|" \
    -e "s|@CLOCK@|$clock|" \
    -e "s|@RESET@|$reset|" \
    -e "s|@RESET_CYCLES@|$reset_cycles|" \
    -e "s|@THREADS@|$threads|" \
    -e "s|@WALL@|$wall|" \
    -e "s|@RSS_GB@|$rss_gb|" \
    "$template" > "$job_dir/job.yaml"

equiv_run "$job_dir" "$wall" "netlist $netlist ($netlist_top)" "boxes ${boxes[*]:--}" || exit 1
echo "equiv: PASS"
