#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : run mutant rows against their tests on Poppy or SymbiYosys
# =============================================================================
# Usage: tools/run_mutants.sh <table> <unit>...
# Each row is applied to its own copy of the tree. A failing test or its
# cycle watchdog kills the mutant; a build error or a wall-clock limit does not.
set -euo pipefail

table=$1
shift
units=" $* "
out=${MUTANT_OUT:-build/mutants}
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-1200}

command -v poppy >/dev/null || { echo "error: simulator 'poppy' is not on PATH"; exit 1; }
[ -f "$table" ] || { echo "error: mutant table $table is missing"; exit 1; }
[ -n "${*:-}" ] || { echo "error: no units given"; exit 1; }

rm -rf "$out"
mkdir -p "$out"
root=$(pwd)

# -----------------------------------------------------------------------------
# One test in one tree: pass, fail, build or timeout
# -----------------------------------------------------------------------------
run_test() {
  local tree=$1 unit=$2 name=$3 log=$4 entry status=0
  # A test named formal:JOB:TASK is a SymbiYosys task of formal/JOB.sby. A
  # counterexample fails it; an undecided proof or an error does not.
  if [[ $name == formal:* ]]; then
    cd "$tree"
    FORMAL_OUT="$log.formal" FORMAL_PARALLEL=1 FORMAL_TIMEOUT="$TEST_LIMIT" \
      formal/run_proofs.sh "${name#formal:}" > "$log" 2>&1 || status=$?
    if grep -q ' TIMEOUT after' "$log"; then
      echo "timeout"
    elif [ $status -eq 0 ]; then
      echo "pass"
    elif grep -q ' FAIL (FAIL)' "$log"; then
      echo "fail"
    else
      echo "build"
    fi
    return
  fi
  entry=$(awk -v n="$name" '{ sub(/#.*/, "") } $1 == n { $1 = ""; print; exit }' "$tree"/dv/units/*/tests.list "$tree"/dv/tests/*.list)
  [ -n "$entry" ] || { echo "missing"; return; }
  read -r top filelist seed plusargs <<< "$entry"
  if [[ " $plusargs " == *" +random_init "* ]]; then
    plusargs="$plusargs --two-state=random:$seed"
  fi
  cd "$tree"
  poppy sim --lint-only -f "$filelist" --top "$top" > "$log.build" 2>&1 || { echo "build"; return; }
  # shellcheck disable=SC2086
  timeout "$TEST_LIMIT" poppy sim -f "$filelist" --top "$top" --seed "$seed" $plusargs > "$log" 2>&1 || status=$?
  if [ $status -eq 124 ]; then
    echo "timeout"
  elif [ $status -ne 0 ] || grep -q 'TEST FAILED' "$log" || ! grep -q '^TEST PASSED' "$log"; then
    echo "fail"
  else
    echo "pass"
  fi
}

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
run_row() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7 waiver=$8 tree verdict script
  tree=$MUTANT_OUT_DIR/$id
  mkdir -p "$tree"
  tar -C "$MUTANT_ROOT" --exclude=./build --exclude=./.git -cf - . | tar -C "$tree" -xf -
  # A line that moved since the draw is found again as the nearest line with
  # the same text, so edits elsewhere in the file do not drop its row.
  if ! OLD="$old" NEW="$new" awk -v n="$line" '
      function body(s) { sub(/^[[:space:]]*/, "", s); sub(/[[:space:]]+$/, "", s); return s }
      NR == FNR {
        if (body($0) == ENVIRON["OLD"]) {
          d = (FNR > n) ? FNR - n : n - FNR
          if (best == "" || d < best) { best = d; target = FNR }
        }
        next
      }
      FNR == target {
        match($0, /^[[:space:]]*/)
        print substr($0, 1, RLENGTH) ENVIRON["NEW"]
        found = 1
        next
      }
      { print }
      END { exit !found }' "$tree/$file" "$tree/$file" > "$tree/$file.mutant"; then
    verdict="not run (the text of line $line is gone from $file)"
  else
    mv "$tree/$file.mutant" "$tree/$file"
    case $(run_test "$tree" "$unit" "$test" "$MUTANT_OUT_DIR/$id.log") in
      fail)    verdict="killed" ;;
      pass)
        case $waiver in
          proved*)
            # The equivalence proof named by the waiver runs again here, on
            # the unmutated tree, and the row stands only if it passes
            script=$(grep -o 'formal/mutant_m[0-9]*\.sh' <<< "$waiver" | head -1)
            if [ -z "$script" ]; then
              verdict="survived, proof script not named ($waiver)"
            elif (cd "$MUTANT_ROOT" && timeout "$TEST_LIMIT" bash "$script") > "$MUTANT_OUT_DIR/$id.proof.log" 2>&1; then
              verdict="survived, $waiver, proof passed in this run"
            else
              verdict="survived, equivalence proof $script failed in this run"
            fi ;;
          ?*)      verdict="survived, waived ($waiver)" ;;
          *)       verdict=survived ;;
        esac ;;
      build)   verdict="not run (build error)" ;;
      timeout) verdict="not run (wall-clock limit)" ;;
      *)       verdict="not run (test $test in no unit test list)" ;;
    esac
  fi
  rm -rf "$tree"
  echo "$id $unit $test: $verdict" > "$MUTANT_OUT_DIR/$id.result"
}
export -f run_test run_row
export MUTANT_OUT_DIR=$root/$out MUTANT_ROOT=$root TEST_LIMIT=$limit

# -----------------------------------------------------------------------------
# Rows of the enabled units, after each test passes unmutated
# -----------------------------------------------------------------------------
rows=$out/rows.txt
: > "$rows"
baseline_failed=0
while IFS=$'\t' read -r id unit file line old new test waiver; do
  [[ $id =~ ^M[0-9]+$ ]] || continue
  [[ $units == *" $unit "* ]] || continue
  if [ ! -f "$out/baseline_$unit.$test" ]; then
    result=$(run_test "$root" "$unit" "$test" "$root/$out/baseline_$unit.$test.log")
    echo "$result" > "$out/baseline_$unit.$test"
    [ "$result" = pass ] || { echo "baseline $unit/$test: $result"; baseline_failed=1; }
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test" "$waiver" >> "$rows"
done < "$table"
[ $baseline_failed -eq 0 ] || { echo "error: a test fails without its mutant"; exit 1; }
[ -s "$rows" ] || { echo "error: no rows for units:$units"; exit 1; }

xargs -0 -n 8 -P "$jobs" bash -c 'run_row "$@"' _ < "$rows"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
cat "$out"/*.result
killed=$(cat "$out"/*.result | grep -c ': killed$' || true)
survived=$(cat "$out"/*.result | grep -c ': survived$\|: survived, \(equivalence proof\|proof script\)' || true)
not_run=$(cat "$out"/*.result | grep -c ': not run' || true)
waived=$(cat "$out"/*.result | grep -c ': survived, waived' || true)
proved=$(cat "$out"/*.result | grep -c ': survived, proved' || true)
echo "$killed killed, $survived survived, $proved proved equivalent, $waived waived, $not_run not run"
[ "$survived" -eq 0 ] && [ "$not_run" -eq 0 ]
