#!/usr/bin/env bash
# =============================================================================
# run_proofs.sh : run SymbiYosys proof tasks with a time limit each
# =============================================================================
# Usage: formal/run_proofs.sh JOB:TASK... Each argument names formal/JOB.sby
# and one of its tasks. A task passes only when SymbiYosys reports PASS within
# FORMAL_TIMEOUT seconds; a failure, an unknown result, an error or the time
# limit fails it. FORMAL_PARALLEL tasks run at once.
set -euo pipefail

cd "$(dirname "$0")/.."
root=$PWD
out=${FORMAL_OUT:-build/formal}
[[ $out == /* ]] || out=$root/$out
limit=${FORMAL_TIMEOUT:-300}
jobs=${FORMAL_PARALLEL:-2}

command -v sby >/dev/null || { echo "error: sby is not on PATH"; exit 1; }
command -v yosys >/dev/null || { echo "error: yosys is not on PATH"; exit 1; }
[ $# -gt 0 ] || { echo "error: no proof tasks given"; exit 1; }
mkdir -p "$out" build/formal/rtl

# The proof reader takes no concurrent assertions, so the RAM wrapper is read
# from a copy of the RTL file without its assertion section, at the place the
# proof files name
# (written aside and moved, so a run that copies it at the same time never
# sees it half written)
awk '/^  \/\/ Assertions/ { skip = 1 } /^endmodule/ { skip = 0 } !skip' \
  rtl/common/rdg_ram_2p.sv > build/formal/rtl/rdg_ram_2p.sv.$$
mv build/formal/rtl/rdg_ram_2p.sv.$$ build/formal/rtl/rdg_ram_2p.sv
grep -q '^module rdg_ram_2p' build/formal/rtl/rdg_ram_2p.sv || { echo "error: RAM wrapper copy is empty"; exit 1; }

run_task() {
  local job=${1%%:*} task=${1#*:} dir status=0 verdict start
  dir=$out/${job}_$task
  start=$(date +%s)
  (cd "$root/formal" && timeout "$limit" sby -f "$job.sby" -d "$dir" "$task") > "$dir.log" 2>&1 || status=$?
  if [ "$status" -eq 124 ]; then
    verdict="TIMEOUT after ${limit} s"
  elif [ "$status" -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$dir.log"; then
    verdict=PASS
    if grep -q 'successful proof by k-induction' "$dir.log"; then
      verdict="PASS (k-induction)"
    elif grep -q 'engine_0 (abc pdr) returned PASS' "$dir.log"; then
      verdict="PASS (pdr)"
    elif grep -q 'engine_0 (abc bmc3) returned PASS\|returned pass for basecase' "$dir.log"; then
      verdict="PASS (bounded)"
    fi
  else
    verdict=$(grep -o 'DONE ([A-Z]*' "$dir.log" | tail -1 | cut -c7- || true)
    verdict="FAIL (${verdict:-no result})"
  fi
  printf '%-28s %-24s %4d s\n' "$job:$task" "$verdict" $(($(date +%s) - start))
}
export -f run_task
export root out limit

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_task {}' | tee "$out/summary.txt"
failed=$(grep -vc ' PASS' "$out/summary.txt" || true)
[ "$failed" -eq 0 ] || { echo "formal: $failed of $# proof tasks did not pass"; exit 1; }
echo "formal: all $# proof tasks passed"
