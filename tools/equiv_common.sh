# =============================================================================
# equiv_common.sh : libraries, eqcheck run and verdict of the equivalence jobs
# =============================================================================
# Sourced by equiv.sh and equiv_routed.sh.

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# Sets the array libs (standard cells first, then every SRAM macro) and the
# string lib_list for a job file
equiv_libraries() {
  local pdk=$PDK_ROOT/ihp-sg13g2/libs.ref
  libs=("$pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib")
  for lib in "$pdk"/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib; do
    libs+=("$lib")
  done
  lib_list=$(printf "'%s', " "${libs[@]}")
  lib_list=${lib_list%, }
}

# -----------------------------------------------------------------------------
# Run and verdict
# -----------------------------------------------------------------------------
# equiv_run JOB_DIR WALL [LINE..] runs job.yaml in JOB_DIR and writes the LINE
# words, then exit status, time, budget, memory and verdict into result.txt.
# The budget is eqcheck's own; the outer limit only ends a run that overstays
# it, which then counts as no answer (status 124). Returns 0 only for exit
# status 0 with an EQUIVALENT verdict.
equiv_run() {
  local job_dir=$1
  local wall=$2
  shift 2
  local status=0
  local start
  start=$(date +%s)
  (cd "$job_dir" && timeout --kill-after=30 $((wall + 300)) \
    /usr/bin/time -f 'peak memory %M kB' eqcheck --config job.yaml) > "$job_dir/eqcheck.out" 2>&1 \
    || status=$?
  local seconds=$(( $(date +%s) - start ))
  local verdict memory
  verdict=$(grep -o 'Verdict: .*' "$job_dir/eqcheck.out" | tail -1 || true)
  memory=$(grep -o 'peak memory .*' "$job_dir/eqcheck.out" | tail -1 || true)
  {
    printf '%s\n' "$@"
    echo "exit $status"
    echo "time $seconds s"
    echo "budget $wall s"
    echo "memory ${memory#peak memory }"
    echo "verdict ${verdict:-none}"
  } | tee "$job_dir/result.txt"
  if [ $status -ne 0 ] || [[ $verdict != "Verdict: EQUIVALENT"* ]]; then
    echo "equiv: FAIL, see $job_dir/eqcheck.out"
    return 1
  fi
}
