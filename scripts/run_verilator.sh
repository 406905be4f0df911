#!/usr/bin/env bash
# =============================================================================
# run_verilator.sh : build and run test lists under Verilator
# =============================================================================
# Usage: scripts/run_verilator.sh LIST... Lines are those of the simulator's
# test lists. Each top and file list is built once, one build at a time, and
# the tests then run in parallel. +random_init starts every variable from a
# random value drawn from the seed. COVERAGE=1 adds line and user coverage
# and writes one data file per test.
set -euo pipefail

out=${TEST_OUT:-build/verilator}
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-1800}
coverage=${COVERAGE:-0}

command -v verilator >/dev/null || { echo "error: verilator is not on PATH"; exit 1; }
[ $# -gt 0 ] || { echo "error: no test list given"; exit 1; }

# -----------------------------------------------------------------------------
# Test lists
# -----------------------------------------------------------------------------
rm -rf "$out/run"
mkdir -p "$out/run" "$out/obj"
jobfile=$out/run/jobs.txt
order=$out/run/order.txt
: > "$jobfile"
: > "$order"
declare -A builds=()

for list in "$@"; do
  [ -f "$list" ] || { echo "error: $list is missing"; exit 1; }
  group=$(basename "$(dirname "$list")")-$(basename "$list" .list)
  mkdir -p "$out/run/$group"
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
    base=$out/run/$group/$name
    printf '%s\n' "$group/$name" >> "$order"
    if [ ${#field[@]} -lt 4 ] || ! [[ ${field[3]} =~ ^[0-9]+$ ]]; then
      echo "FAIL $list:$number cannot parse line" > "$base.result"
      continue
    fi
    key=${field[1]}-$(echo "${field[2]}" | tr '/.' '__')
    builds[$key]="${field[1]} ${field[2]}"
    printf '%s\n%s\n%s\n' "$known" "$key" "${field[*]:3}" > "$base.job"
    printf '%s\n' "$base" >> "$jobfile"
  done < "$list"
done

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# The top-level testbench is built without optimization, in Verilator and
# in the C++ compiler, because its class code alone takes over half an hour
# to compile optimized.
for key in "${!builds[@]}"; do
  read -r top filelist <<< "${builds[$key]}"
  dir=$out/obj/$key
  opt=(-O3)
  [ "$top" = tb_top ] && opt=(-O0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
  flags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style "${opt[@]}"
         --x-assign unique --x-initial unique --top-module "$top" -f "$filelist"
         -Mdir "$dir" -j "$jobs")
  [ "$coverage" = 1 ] && flags+=(--coverage-line --coverage-user)
  if [ -x "$dir/V$top" ] && [ -f "$dir/flags.txt" ] && [ "$(cat "$dir/flags.txt")" = "${flags[*]}" ] &&
     [ -z "$(find rtl dv -newer "$dir/V$top" -name '*.sv*' -print -quit)" ]; then
    echo "build $key: up to date"
    continue
  fi
  echo "build $key"
  mkdir -p "$dir"
  if nice verilator "${flags[@]}" > "$dir/build.log" 2>&1; then
    echo "${flags[*]}" > "$dir/flags.txt"
  else
    rm -f "$dir/V$top"
    echo "build $key: failed, see $dir/build.log"
  fi
done

# -----------------------------------------------------------------------------
# One test
# -----------------------------------------------------------------------------
run_one() {
  local base=$1 known key seed rest top verdict status=0
  local -a plusargs
  { read -r known; read -r key; read -r seed rest; } < "$base.job"
  read -r -a plusargs <<< "${rest:-}"
  top=${key%%-*}
  local binary=$VL_OUT/obj/$key/V$top
  local reset_mode=0
  [[ " ${plusargs[*]} " == *" +random_init "* ]] && reset_mode=2
  plusargs+=("+verilator+seed+$seed" "+verilator+rand+reset+$reset_mode")
  [ "$VL_COVERAGE" = 1 ] && plusargs+=("+verilator+coverage+file+$base.dat")
  if [ ! -x "$binary" ]; then
    verdict="FAIL build failed"
  else
    echo "V$top ${plusargs[*]}" > "$base.log"
    timeout "$VL_LIMIT" nice "$binary" "${plusargs[@]}" >> "$base.log" 2>&1 || status=$?
    if [ $status -eq 124 ]; then
      verdict="FAIL wall-clock limit of ${VL_LIMIT} s"
    elif [ $status -ne 0 ]; then
      verdict="FAIL exit $status"
    elif grep -q 'TEST FAILED' "$base.log"; then
      verdict="FAIL log reports TEST FAILED"
    elif ! grep -q '^TEST PASSED' "$base.log"; then
      verdict="FAIL no TEST PASSED line"
    else
      verdict="PASS"
    fi
  fi
  [ -n "$known" ] && verdict="KNOWN ($known) ${verdict%% *}"
  echo "$verdict" > "$base.result"
}
export -f run_one
export VL_OUT=$out VL_LIMIT=$limit VL_COVERAGE=$coverage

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
  result=$(cat "$out/run/$test.result" 2>/dev/null || echo "FAIL no result")
  case $result in
    PASS*)  passed=$((passed + 1)); echo "PASS  $test" ;;
    KNOWN*) known=$((known + 1));   echo "KNOWN $test ${result#KNOWN }" ;;
    *)      failed=$((failed + 1)); echo "FAIL  $test: ${result#FAIL }" ;;
  esac
done < "$order"

echo "known issues: $known"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
