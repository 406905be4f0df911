#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run test lists on Poppy, one log per test
# =============================================================================
# Usage: tools/run_tests.sh [unit | list]. The list format is in
# scripts/test_lists.sh. The plusarg +random_init starts every variable from a
# random two-state value drawn from the seed.
set -euo pipefail

out=${TEST_OUT:-build/test}
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-1200}

command -v poppy >/dev/null || { echo "error: simulator 'poppy' is not on PATH"; exit 1; }

# -----------------------------------------------------------------------------
# Test lists
# -----------------------------------------------------------------------------
shopt -s nullglob
if [[ ${1:-} == *.list ]]; then
  lists=("$1")
  [ -f "${lists[0]}" ] || { echo "error: ${lists[0]} is missing"; exit 1; }
elif [ -n "${1:-}" ]; then
  lists=("dv/units/$1/tests.list")
  [ -f "${lists[0]}" ] || { echo "error: ${lists[0]} is missing"; exit 1; }
else
  lists=(dv/units/*/tests.list dv/tests/*.list)
fi
[ ${#lists[@]} -gt 0 ] || { echo "error: no test lists found"; exit 1; }

rm -rf "$out"
mkdir -p "$out"
source scripts/test_lists.sh
read_test_lists "$out" "${lists[@]}"
jobfile=$out/jobs.txt

# -----------------------------------------------------------------------------
# One test
# -----------------------------------------------------------------------------
run_one() {
  local base=$1 reason text verdict status=0 top filelist seed
  local -a plusargs
  local plusargs_line
  { read -r reason; read -r top filelist seed plusargs_line; read -r text; } < "$base.job"
  read -r -a plusargs <<< "${plusargs_line:-}"
  if [[ " ${plusargs[*]} " == *" +random_init "* ]]; then
    plusargs+=("--two-state=random:$seed")
  fi
  if [ ! -f "$filelist" ]; then
    verdict="FAIL file list $filelist is missing"
  else
    echo "poppy sim -f $filelist --top $top --seed $seed ${plusargs[*]}" > "$base.log"
    timeout "$TEST_LIMIT" poppy sim -f "$filelist" --top "$top" --seed "$seed" "${plusargs[@]}" \
      >> "$base.log" 2>&1 || status=$?
    verdict=$(job_verdict "$base.log" $status "$TEST_LIMIT" "$text" "$reason")
  fi
  echo "$verdict" > "$base.result"
}
export -f run_one log_verdict known_verdict job_verdict
export TEST_LIMIT=$limit

# Poppy prints $error, $fatal and failed assertions as lines that start with
# ERROR: or FATAL:, and compile errors as <file>:<line>: error:
export TEST_ERROR_LINES='^(ERROR|FATAL): |^[^ ]+:[0-9]+: error: |^poppy: error: '
export TEST_CLOSING_LINES='^FATAL: .*: test failed$'

if [ -s "$jobfile" ]; then
  xargs -P "$jobs" -n 1 bash -c 'run_one "$1"' _ < "$jobfile"
fi

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
print_test_summary "$out"
