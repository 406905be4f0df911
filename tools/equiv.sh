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
pdk=$PDK_ROOT/ihp-sg13g2/libs.ref
template=$(dirname "$0")/equiv_job.yaml.in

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

libs=("$pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib")
for lib in "$pdk"/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib; do
  libs+=("$lib")
done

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
# Job
# -----------------------------------------------------------------------------
# A module without the reset port (a datapath lane) is compared from any
# power-up state
no_reset=()
if [ -z "$reset" ]; then
  no_reset=(-e '/^reset/d')
fi
lib_list=$(printf "'%s', " "${libs[@]}")
sed "${no_reset[@]}" \
    -e "s|@TOP@|$top|g" \
    -e "s|@NETLIST_TOP@|$netlist_top|g" \
    -e "s|@LIBS@|${lib_list%, }|" \
    -e "s|@CLOCK@|$clock|" \
    -e "s|@RESET@|$reset|" \
    -e "s|@RESET_CYCLES@|$reset_cycles|" \
    -e "s|@THREADS@|$threads|" \
    -e "s|@WALL@|$wall|" \
    -e "s|@RSS_GB@|$rss_gb|" \
    "$template" > "$job_dir/job.yaml"

# The budget is eqcheck's own; the outer limit only ends a run that overstays
# it, which then counts as no answer (status 124).
status=0
start=$(date +%s)
(cd "$job_dir" && timeout --kill-after=30 $((wall + 300)) \
  /usr/bin/time -f 'peak memory %M kB' eqcheck --config job.yaml) > "$job_dir/eqcheck.out" 2>&1 \
  || status=$?
seconds=$(( $(date +%s) - start ))

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
verdict=$(grep -o 'Verdict: .*' "$job_dir/eqcheck.out" | tail -1 || true)
memory=$(grep -o 'peak memory .*' "$job_dir/eqcheck.out" | tail -1 || true)
{
  echo "netlist $netlist ($netlist_top)"
  echo "boxes ${boxes[*]:--}"
  echo "exit $status"
  echo "time $seconds s"
  echo "budget $wall s"
  echo "memory ${memory#peak memory }"
  echo "verdict ${verdict:-none}"
} | tee "$job_dir/result.txt"
if [ $status -ne 0 ] || [[ $verdict != "Verdict: EQUIVALENT"* ]]; then
  echo "equiv: FAIL, see $job_dir/eqcheck.out"
  exit 1
fi
echo "equiv: PASS"
