#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run test lists on Poppy, one log per test
# =============================================================================
# Usage: tools/run_tests.sh [unit]. Lines are <name> <top> <filelist> <seed>
# [+plusargs]; a trailing "# KNOWN-ISSUE: reason" runs the test without
# counting it as a failure. The plusarg +random_init starts every variable
# from a random two-state value drawn from the seed.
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
jobfile=$out/jobs.txt
: > "$jobfile"

for list in "${lists[@]}"; do
  case $list in
    dv/units/*) group=$(basename "$(dirname "$list")") ;;
    *)          group=tests/$(basename "$list" .list) ;;
  esac
  mkdir -p "$out/$group"
  number=0
  while IFS= read -r line || [ -n "$line" ]; do
    number=$((number + 1))
    known=""
    if [[ $line =~ \#[[:space:]]*KNOWN-ISSUE:[[:space:]]*(.*)$ ]]; then
      known=${BASH_REMATCH[1]}
      [ -n "$known" ] || known="no reason given"
    fi
    line=${line%%#*}
    read -r -a field <<< "$line"
    [ ${#field[@]} -gt 0 ] || continue
    name=${field[0]}
    if [ ${#field[@]} -lt 4 ] || ! [[ ${field[3]} =~ ^[0-9]+$ ]]; then
      echo "FAIL $list:$number cannot parse line" > "$out/$group/line$number.result"
      printf '%s\n' "$group/line$number" >> "$out/order.txt"
      continue
    fi
    if [ -e "$out/$group/$name.job" ]; then
      echo "FAIL $group/$name is listed twice" > "$out/$group/$name.dup$number.result"
      printf '%s\n' "$group/$name.dup$number" >> "$out/order.txt"
      continue
    fi
    printf '%s\n%s\n' "$known" "${field[*]:1}" > "$out/$group/$name.job"
    printf '%s\n' "$group/$name" >> "$out/order.txt"
    printf '%s\n' "$out/$group/$name" >> "$jobfile"
  done < "$list"
done

# -----------------------------------------------------------------------------
# One test
# -----------------------------------------------------------------------------
run_one() {
  local base=$1 known verdict status=0 top filelist seed
  local -a plusargs
  local plusargs_line
  { read -r known; read -r top filelist seed plusargs_line; } < "$base.job"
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
    if [ $status -eq 124 ]; then
      verdict="FAIL wall-clock limit of ${TEST_LIMIT} s"
    elif [ $status -ne 0 ]; then
      verdict="FAIL simulator exit $status"
    elif grep -q 'TEST FAILED' "$base.log"; then
      verdict="FAIL log reports TEST FAILED"
    elif ! grep -q '^TEST PASSED' "$base.log"; then
      verdict="FAIL no TEST PASSED line"
    else
      verdict="PASS"
    fi
  fi
  if [ -n "$known" ]; then
    verdict="KNOWN ($known) ${verdict%% *}"
  fi
  echo "$verdict" > "$base.result"
}
export -f run_one
export TEST_LIMIT=$limit

if [ -s "$jobfile" ]; then
  xargs -P "$jobs" -n 1 bash -c 'run_one "$1"' _ < "$jobfile"
fi

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
passed=0
failed=0
known=0
while IFS= read -r test; do
  result=$(cat "$out/$test.result" 2>/dev/null || echo "FAIL no result")
  case $result in
    PASS*)  passed=$((passed + 1)); echo "PASS  $test" ;;
    KNOWN*) known=$((known + 1));   echo "KNOWN $test ${result#KNOWN }" ;;
    *)      failed=$((failed + 1)); echo "FAIL  $test: ${result#FAIL }" ;;
  esac
done < "$out/order.txt"

echo "known issues: $known"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
