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
pdk=$PDK_ROOT/ihp-sg13g2/libs.ref
template=$(dirname "$0")/equiv_routed_job.yaml.in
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
# Job
# -----------------------------------------------------------------------------
rm -rf "$job_dir"
mkdir -p "$job_dir/in"
job_dir=$(realpath "$job_dir")
cp "$(realpath "$synthesized")" "$job_dir/in/synthesized.v"
cp "$(realpath "$routed")" "$job_dir/in/routed.v"

libs=("$pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib")
for lib in "$pdk"/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib; do
  libs+=("$lib")
done
lib_list=$(printf "'%s', " "${libs[@]}")
sed -e "s|@TOP@|$top|g" \
    -e "s|@LIBS@|${lib_list%, }|" \
    -e "s|@CLOCK@|$clock|" \
    -e "s|@THREADS@|$threads|" \
    -e "s|@WALL@|$wall|" \
    -e "s|@RSS_GB@|$rss_gb|" \
    "$template" > "$job_dir/job.yaml"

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
  echo "routed $routed"
  echo "synthesized $synthesized"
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
echo "equiv: PASS, the routed netlist equals the synthesized netlist, whose units equal the RTL"
