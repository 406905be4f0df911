# =============================================================================
# test_lists.sh : test list reading and verdicts for the test runners
# =============================================================================
# Sourced by tools/run_tests.sh, scripts/run_verilator.sh and tools/gate.sh.
# Lines are <name> <top> <filelist> <seed> [+plusargs], and a line may end in
# a known-issue marker:
#
#   # KNOWN-ISSUE[<failure text>]: <reason>
#
# The failure text is the fixed part of the error line that the test prints
# for its known miss, with * standing for any text such as a measured figure.
# It cannot hold "]". A marked test counts as KNOWN only if the simulator
# exited with status 1, the log holds the testbench's closing "TEST FAILED: N
# errors", every error line of the log holds the failure text, and exactly N
# of them do. Any other failure of a marked test is a FAIL. A marked test that
# passes is STALE and fails the run, because its marker and the known issues
# of the test plan must then be removed together. A marker without failure
# text or reason does not parse.
#
# The runner exports the simulator's message formats as extended regular
# expressions. TEST_ERROR_LINES matches its error lines ($error, $fatal,
# failed assertions and compile errors), and TEST_CLOSING_LINES the error
# lines that the testbench's closing $fatal prints after its TEST FAILED line.

# -----------------------------------------------------------------------------
# Lists into one job file per test
# -----------------------------------------------------------------------------
# Writes OUT/jobs.txt (job paths), OUT/order.txt (report order) and, per test,
# OUT/<group>/<name>.job holding the known-issue reason, the line's fields and
# the failure text.
read_test_lists() {
  local out=$1 list group number line name reason text fields
  local marker='#[[:space:]]*KNOWN-ISSUE\[([^]]+)\]:[[:space:]]*([^[:space:]].*)$'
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
      fields=${line%%#*}
      read -r -a field <<< "$fields"
      [ ${#field[@]} -gt 0 ] || continue
      name=${field[0]}
      if [ ${#field[@]} -lt 4 ] || ! [[ ${field[3]} =~ ^[0-9]+$ ]]; then
        echo "FAIL $list:$number cannot parse line" > "$out/$group/line$number.result"
        printf '%s\n' "$group/line$number" >> "$out/order.txt"
        continue
      fi

      # Known-issue marker
      reason=""
      text=""
      if [[ $line == *KNOWN-ISSUE* ]]; then
        if [[ $line =~ $marker ]]; then
          text=${BASH_REMATCH[1]}
          reason=${BASH_REMATCH[2]}
        else
          echo "FAIL $list:$number known-issue marker does not parse" > "$out/$group/line$number.result"
          printf '%s\n' "$group/line$number" >> "$out/order.txt"
          continue
        fi
      fi

      if [ -e "$out/$group/$name.job" ]; then
        echo "FAIL $group/$name is listed twice" > "$out/$group/$name.dup$number.result"
        printf '%s\n' "$group/$name.dup$number" >> "$out/order.txt"
        continue
      fi
      printf '%s\n%s\n%s\n' "$reason" "${field[*]:1}" "$text" > "$out/$group/$name.job"
      printf '%s\n' "$group/$name" >> "$out/order.txt"
      printf '%s\n' "$out/$group/$name" >> "$out/jobs.txt"
    done < "$list"
  done
}

# -----------------------------------------------------------------------------
# Verdict of one log
# -----------------------------------------------------------------------------
# A simulator may go on past $error and failed assertions and still exit 0,
# so a passing log is searched for error lines too.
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
  elif [ -n "${TEST_ERROR_LINES:-}" ] && grep -Eq "$TEST_ERROR_LINES" "$log"; then
    echo "FAIL error line in the log"
  else
    echo "PASS"
  fi
}

# Verdict of one test, by its known-issue failure text where it has one
job_verdict() {
  local log=$1 status=$2 limit=$3 text=$4 reason=$5
  if [ -n "$text" ]; then
    known_verdict "$log" "$status" "$limit" "$text" "$reason"
  else
    log_verdict "$log" "$status" "$limit"
  fi
}

# Verdict of a test with a known issue
known_verdict() {
  local log=$1 status=$2 limit=$3 text=$4 reason=$5 verdict
  local closing errors matched other passed
  if [ -z "${TEST_ERROR_LINES:-}" ] || [ -z "${TEST_CLOSING_LINES:-}" ]; then
    echo "FAIL the runner gives no error-line formats to judge a known issue"
    return
  fi
  verdict=$(log_verdict "$log" "$status" "$limit")
  if [ "$verdict" = PASS ]; then
    echo "STALE known issue no longer seen, the test passed"
    return
  fi
  if [ "$status" -ne 1 ]; then
    echo "$verdict"
    return
  fi
  # The formats are read from the environment, because awk -v would take
  # their backslashes as escapes
  read -r closing errors matched other passed < <(KNOWN_TEXT=$text awk '
    function holds(line, pattern,   parts, count, i, at) {
      count = split(pattern, parts, "*")
      for (i = 1; i <= count; i++) {
        if (parts[i] == "") continue
        at = index(line, parts[i])
        if (at == 0) return 0
        line = substr(line, at + length(parts[i]))
      }
      return 1
    }
    BEGIN {
      text = ENVIRON["KNOWN_TEXT"]
      error_lines = ENVIRON["TEST_ERROR_LINES"]
      closing_lines = ENVIRON["TEST_CLOSING_LINES"]
    }
    /^TEST PASSED/ { passed++ }
    /^TEST FAILED: [0-9]+ errors$/ { closing++; errors = $3; next }
    /^TEST FAILED/ { other++; next }
    $0 ~ error_lines {
      if (closing && $0 ~ closing_lines) next
      if (!closing && holds($0, text)) matched++
      else other++
    }
    END { printf "%d %d %d %d %d\n", closing, errors, matched, other, passed }' "$log")
  if [ "$closing" -ne 1 ] || [ "$passed" -ne 0 ]; then
    echo "FAIL known issue not confirmed, no closing TEST FAILED line of the testbench"
  elif [ "$other" -ne 0 ]; then
    echo "FAIL known issue not confirmed, $other error lines without its failure text"
  elif [ "$matched" -eq 0 ] || [ "$matched" -ne "$errors" ]; then
    echo "FAIL known issue not confirmed, $errors errors counted and $matched printed with its failure text"
  else
    echo "KNOWN ($reason)"
  fi
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
print_test_summary() {
  local out=$1 test result passed=0 failed=0 known=0 stale=0
  while IFS= read -r test; do
    result=$(cat "$out/$test.result" 2>/dev/null || echo "FAIL no result")
    case $result in
      PASS*)  passed=$((passed + 1)); echo "PASS  $test" ;;
      KNOWN*) known=$((known + 1));   echo "KNOWN $test ${result#KNOWN }" ;;
      STALE*) stale=$((stale + 1));   echo "STALE $test: ${result#STALE }" ;;
      *)      failed=$((failed + 1)); echo "FAIL  $test: ${result#FAIL }" ;;
    esac
  done < "$out/order.txt"
  echo "known issues: $known"
  echo "stale known-issue markers: $stale"
  echo "$passed passed, $failed failed"
  [ $failed -eq 0 ] && [ $stale -eq 0 ]
}
