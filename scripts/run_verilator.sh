#!/usr/bin/env bash
# =============================================================================
# run_verilator.sh : build and run test lists under Verilator
# =============================================================================
# Usage: scripts/run_verilator.sh LIST... The list format is in
# scripts/test_lists.sh. Each top and file list is built once, and the tests
# then run in parallel. +random_init starts every
# variable from a random value drawn from the seed. COVERAGE=1 adds line and
# user coverage of rtl/ and writes one data file per test.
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

# The C++ of tb_top is compiled at -O1 (-O0 for the code that runs once),
# because it compiles about a third faster than at -Os and runs at about the
# same speed. The unit testbenches are compiled at -O0, because their tests
# take a few CPU-minutes together and their builds most of the run. With
# coverage, dv/coverage_scope.vlt leaves every file outside rtl/
# uninstrumented.
build_one() {
  local top=$1 filelist=$2 make_jobs=$3 key dir opt=-O0
  key=$top-$(echo "$filelist" | tr '/.' '__')
  dir=$VL_OUT/obj/$key
  [ "$top" = tb_top ] && opt=-O1
  local -a flags=(--cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -O3
                  --x-assign unique --x-initial unique --top-module "$top")
  [ "$VL_COVERAGE" = 1 ] && flags+=(--coverage-line --coverage-user dv/coverage_scope.vlt)
  flags+=(-f "$filelist" -Mdir "$dir")
  # Up to date while the flags are the same and no input that Verilator
  # listed in its dependency file is newer than the binary
  local stale=1 dep
  if [ -x "$dir/V$top" ] && [ -f "$dir/flags.txt" ] && [ "$(cat "$dir/flags.txt")" = "${flags[*]} $opt" ] &&
     [ -f "$dir/V${top}__ver.d" ]; then
    stale=0
    for dep in $(sed 's/^.*: *//' "$dir/V${top}__ver.d"); do
      if [ ! -e "$dep" ] || [ "$dep" -nt "$dir/V$top" ]; then
        stale=1
        break
      fi
    done
  fi
  if [ $stale = 0 ]; then
    echo "build $key: up to date"
    return
  fi
  echo "build $key"
  mkdir -p "$dir"
  if timed "$dir/build.log" verilator "${flags[@]}" -j "$make_jobs" > "$dir/build.log" 2>&1 &&
     { [ ! -d "$VL_RUNTIME" ] || { cp -p "$VL_RUNTIME"/* "$dir"/ && touch "$dir"/verilated*.o; }; } &&
     timed "$dir/build.log" make -C "$dir" -f "V$top.mk" -j "$make_jobs" \
       OPT_FAST="$opt" OPT_SLOW=-O0 OPT_GLOBAL=-O1 >> "$dir/build.log" 2>&1; then
    echo "${flags[*]} $opt" > "$dir/flags.txt"
    if [ ! -d "$VL_RUNTIME" ]; then
      mkdir -p "$VL_RUNTIME.tmp"
      cp -p "$dir"/verilated*.o "$dir"/verilated*.d "$VL_RUNTIME.tmp"/ && mv "$VL_RUNTIME.tmp" "$VL_RUNTIME"
    fi
  else
    rm -f "$dir/V$top"
    echo "build $key: failed, see $dir/build.log"
  fi
}

# Verilator's runtime library is compiled with the same flags in every
# build, so its objects are kept from the first build and copied into the
# others, touched after Verilator has written the makefile they depend on.
runtime=$out/obj/runtime-$(verilator --version | tr -c 'a-zA-Z0-9.\n' _)-cov$coverage
export -f build_one timed
export VL_OUT=$out VL_COVERAGE=$coverage VL_RUNTIME=$runtime

# One build per top and file list, the tb_top builds first because they
# take longest. The first build runs alone with every job and leaves the
# runtime objects. The others then run side by side with one compile job
# each, because most of them are too small to keep several jobs busy.
while IFS= read -r base; do
  { read -r _; read -r top filelist _; } < "$base.job"
  echo "$top $filelist"
done < "$out/run/jobs.txt" | sort -u | awk '{ print ($1 == "tb_top" ? 0 : 1), $0 }' |
  sort -s -n -k1,1 | cut -d' ' -f2- > "$out/run/builds.txt"
if [ -s "$out/run/builds.txt" ]; then
  read -r top filelist < "$out/run/builds.txt"
  build_one "$top" "$filelist" "$jobs"
  tail -n +2 "$out/run/builds.txt" | xargs -r -P "$jobs" -n 2 bash -c 'build_one "$1" "$2" 1' _
fi

# -----------------------------------------------------------------------------
# One test
# -----------------------------------------------------------------------------
run_one() {
  local base=$1 reason top filelist seed rest text verdict status=0
  local -a plusargs
  { read -r reason; read -r top filelist seed rest; read -r text; } < "$base.job"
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
    timed "$base.time" timeout "$VL_LIMIT" "$binary" "${plusargs[@]}" >> "$base.log" 2>&1 || status=$?
    verdict=$(job_verdict "$base.log" $status "$VL_LIMIT" "$text" "$reason")
  fi
  echo "$verdict" > "$base.result"
}
export -f run_one log_verdict known_verdict job_verdict timed
export VL_OUT=$out VL_LIMIT=$limit VL_COVERAGE=$coverage

# Verilator goes on past $error and failed assertions under the raised error
# limit, printing %Error lines, and ends a $fatal with a %Fatal line and a
# $stop line
export TEST_ERROR_LINES='^(\[[0-9]+\] )?%(Error|Fatal)'
export TEST_CLOSING_LINES=': test failed$|^%Error: .*: Verilog \$stop$'

# The random tests of tb_top run first and the unit tests last, so that the
# longest tests do not start at the end of the run
if [ -s "$out/run/jobs.txt" ]; then
  while IFS= read -r base; do
    { read -r _; read -r top _ _ rest; } < "$base.job"
    rank=2
    [ "$top" = tb_top ] && rank=1
    [[ " ${rest:-} " == *" +TEST=random "* ]] && rank=0
    echo "$rank $base"
  done < "$out/run/jobs.txt" | sort -s -n -k1,1 | cut -d' ' -f2- |
    xargs -P "$jobs" -n 1 bash -c 'run_one "$1"' _
fi

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
print_test_summary "$out/run"
