#!/usr/bin/env bash
# =============================================================================
# run_verilator.sh : build and run test lists under Verilator
# =============================================================================
# Usage: scripts/run_verilator.sh LIST... The list format is in
# scripts/test_lists.sh. Each top and file list is built once, one build at a
# time, and the tests then run in parallel. +random_init starts every
# variable from a random value drawn from the seed. COVERAGE=1 adds line and
# user coverage and writes one data file per test.
set -euo pipefail

out=${TEST_OUT:-build/verilator}
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-1800}
coverage=${COVERAGE:-0}

command -v verilator >/dev/null || { echo "error: verilator is not on PATH"; exit 1; }
[ $# -gt 0 ] || { echo "error: no test list given"; exit 1; }
for list in "$@"; do
  [ -f "$list" ] || { echo "error: $list is missing"; exit 1; }
done

source scripts/test_lists.sh
rm -rf "$out/run"
mkdir -p "$out/run" "$out/obj"
read_test_lists "$out/run" "$@"

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# CPU time and peak memory of each build and test, where GNU time is present
timed() {
  local log=$1
  shift
  if [ -x /usr/bin/time ]; then
    /usr/bin/time -a -o "$log" -f "time: %U s user, %S s system, %e s elapsed, %M KiB peak" "$@"
  else
    "$@"
  fi
}

# The C++ is compiled at -O1 (-O0 for the code that runs once), because the
# top-level testbench compiles about a third faster than at -Os and runs at
# about the same speed. Builds run one at a time with JOBS compile jobs each,
# which keeps a tb_top build near 1 GiB a job.
declare -A builds=()
while IFS= read -r base; do
  { read -r _; read -r top filelist _; } < "$base.job"
  builds[$top-$(echo "$filelist" | tr '/.' '__')]="$top $filelist"
done < "$out/run/jobs.txt"

# Verilator's runtime library is compiled with the same flags in every
# build, so its objects are kept from the first build and copied into the
# others, touched after Verilator has written the makefile they depend on.
runtime=$out/obj/runtime-$(verilator --version | tr -c 'a-zA-Z0-9.\n' _)-cov$coverage

for key in "${!builds[@]}"; do
  read -r top filelist <<< "${builds[$key]}"
  dir=$out/obj/$key
  flags=(--cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -O3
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
  if timed "$dir/build.log" nice verilator "${flags[@]}" > "$dir/build.log" 2>&1 &&
     { [ ! -d "$runtime" ] || { cp -p "$runtime"/* "$dir"/ && touch "$dir"/verilated*.o; }; } &&
     timed "$dir/build.log" nice make -C "$dir" -f "V$top.mk" -j "$jobs" \
       OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 >> "$dir/build.log" 2>&1; then
    echo "${flags[*]}" > "$dir/flags.txt"
    if [ ! -d "$runtime" ]; then
      mkdir -p "$runtime.tmp"
      cp -p "$dir"/verilated*.o "$dir"/verilated*.d "$runtime.tmp"/ && mv "$runtime.tmp" "$runtime"
    fi
  else
    rm -f "$dir/V$top"
    echo "build $key: failed, see $dir/build.log"
  fi
done

# -----------------------------------------------------------------------------
# One test
# -----------------------------------------------------------------------------
run_one() {
  local base=$1 known top filelist seed rest verdict status=0
  local -a plusargs
  { read -r known; read -r top filelist seed rest; } < "$base.job"
  read -r -a plusargs <<< "${rest:-}"
  local binary=$VL_OUT/obj/$top-$(echo "$filelist" | tr '/.' '__')/V$top
  local reset_mode=0
  [[ " ${plusargs[*]} " == *" +random_init "* ]] && reset_mode=2
  plusargs+=("+verilator+seed+$seed" "+verilator+rand+reset+$reset_mode" "+verilator+error+limit+100000")
  [ "$VL_COVERAGE" = 1 ] && plusargs+=("+verilator+coverage+file+$base.dat")
  if [ ! -x "$binary" ]; then
    verdict="FAIL build failed"
  else
    echo "V$top ${plusargs[*]}" > "$base.log"
    timed "$base.time" timeout "$VL_LIMIT" nice "$binary" "${plusargs[@]}" >> "$base.log" 2>&1 || status=$?
    verdict=$(log_verdict "$base.log" $status "$VL_LIMIT")
    # Verilator goes on past $error and failed assertions under the raised
    # error limit and still exits 0
    if [ "$verdict" = PASS ] && grep -q '^\(\[[0-9]*\] \)\?%Error' "$base.log"; then
      verdict="FAIL %Error in the log"
    fi
  fi
  [ -n "$known" ] && verdict="KNOWN ($known) ${verdict%% *}"
  echo "$verdict" > "$base.result"
}
export -f run_one log_verdict timed
export VL_OUT=$out VL_LIMIT=$limit VL_COVERAGE=$coverage

if [ -s "$out/run/jobs.txt" ]; then
  xargs -P "$jobs" -n 1 bash -c 'run_one "$1"' _ < "$out/run/jobs.txt"
fi

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
print_test_summary "$out/run"
