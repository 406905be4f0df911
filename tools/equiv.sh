#!/usr/bin/env bash
# =============================================================================
# equiv.sh : eqcheck of one netlist against the RTL of its build
# =============================================================================
# Usage: tools/equiv.sh TOP FILE_LIST NETLIST STAGES JOB_DIR [NAME=VALUE..]
# The NAME=VALUE words are the parameters of the top. EQUIV_WALL (seconds),
# EQUIV_RSS_GB and EQUIV_THREADS bound the search. Only exit status 0 of
# eqcheck passes; a difference, no answer or a refused input fails the step.
set -euo pipefail

[ $# -ge 5 ] || { echo "usage: $0 TOP FILE_LIST NETLIST STAGES JOB_DIR [NAME=VALUE..]"; exit 2; }
top=$1
file_list=$2
netlist=$3
stages=$4
job_dir=$5
shift 5
parameters=("$@")

wall=${EQUIV_WALL:-7200}
rss_gb=${EQUIV_RSS_GB:-6}
threads=${EQUIV_THREADS:-4}
clock=${EQUIV_CLOCK:-i_clk}
reset=${EQUIV_RESET:-i_rst_n}
reset_cycles=${EQUIV_RESET_CYCLES:-2}
pdk=$PDK_ROOT/ihp-sg13g2/libs.ref
template=$(dirname "$0")/equiv_job.yaml.in

for tool in gatesyn eqcheck; do
  command -v $tool >/dev/null || { echo "error: '$tool' is not on PATH"; exit 1; }
done
for path in "$file_list" "$netlist" "$template"; do
  [ -f "$path" ] || { echo "error: $path is missing"; exit 1; }
done
[ -f "$stages/ladder.txt" ] || { echo "error: $stages holds no synthesis stages (ladder.txt)"; exit 1; }

# -----------------------------------------------------------------------------
# Inputs one folder below the job folder
# -----------------------------------------------------------------------------
# eqcheck refuses inputs in its working folder and paths through a symbolic
# link, so the job runs in the resolved folder on copies of its inputs.
rm -rf "$job_dir"
mkdir -p "$job_dir/in"
job_dir=$(realpath "$job_dir")
cp "$(realpath "$netlist")" "$job_dir/in/netlist.v"
cp -r "$(realpath "$stages")" "$job_dir/in/stages"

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
lib_list=$(printf "'%s', " "${libs[@]}")
sed -e "s|@TOP@|$top|g" \
    -e "s|@LIBS@|${lib_list%, }|" \
    -e "s|@CLOCK@|$clock|" \
    -e "s|@RESET@|$reset|" \
    -e "s|@RESET_CYCLES@|$reset_cycles|" \
    -e "s|@THREADS@|$threads|" \
    -e "s|@WALL@|$wall|" \
    -e "s|@RSS_GB@|$rss_gb|" \
    "$template" > "$job_dir/job.yaml"

status=0
start=$(date +%s)
(cd "$job_dir" && /usr/bin/time -f 'peak memory %M kB' eqcheck --config job.yaml) > "$job_dir/eqcheck.out" 2>&1 \
  || status=$?
seconds=$(( $(date +%s) - start ))

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
verdict=$(grep -o 'Verdict: .*' "$job_dir/eqcheck.out" | tail -1 || true)
memory=$(grep -o 'peak memory .*' "$job_dir/eqcheck.out" | tail -1 || true)
{
  echo "netlist  $netlist"
  echo "exit     $status"
  echo "time     $seconds s"
  echo "memory   ${memory#peak memory }"
  echo "verdict  ${verdict:-none}"
} | tee "$job_dir/result.txt"
if [ $status -ne 0 ] || [[ $verdict != "Verdict: EQUIVALENT"* ]]; then
  echo "equiv: FAIL, see $job_dir/eqcheck.out"
  exit 1
fi
echo "equiv: PASS"
