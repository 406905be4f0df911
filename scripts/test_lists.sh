# =============================================================================
# test_lists.sh : test list reading and summary for the test runners
# =============================================================================
# Sourced by tools/run_tests.sh and scripts/run_verilator.sh. Lines are
# <name> <top> <filelist> <seed> [+plusargs]; a trailing
# "# KNOWN-ISSUE: reason" runs the test without counting it as a failure.

# -----------------------------------------------------------------------------
# Lists into one job file per test
# -----------------------------------------------------------------------------
# Writes OUT/jobs.txt (job paths), OUT/order.txt (report order) and, per test,
# OUT/<group>/<name>.job holding the known-issue reason and the line's fields.
read_test_lists() {
  local out=$1 list group number line known name
  local -a field
  shift
  : > "$out/jobs.txt"
  : > "$out/order.txt"
  for list in "$@"; do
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
      printf '%s\n' "$out/$group/$name" >> "$out/jobs.txt"
    done < "$list"
  done
}

# -----------------------------------------------------------------------------
# Verdict of one log
# -----------------------------------------------------------------------------
log_verdict() {
  local log=$1 status=$2 limit=$3
  if [ "$status" -eq 124 ]; then
    echo "FAIL wall-clock limit of ${limit} s"
  elif [ "$status" -ne 0 ]; then
    echo "FAIL simulator exit $status"
  elif grep -q 'TEST FAILED' "$log"; then
    echo "FAIL log reports TEST FAILED"
  elif ! grep -q '^TEST PASSED' "$log"; then
    echo "FAIL no TEST PASSED line"
  else
    echo "PASS"
  fi
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
print_test_summary() {
  local out=$1 test result passed=0 failed=0 known=0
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
}
