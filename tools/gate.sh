#!/usr/bin/env bash
# =============================================================================
# gate.sh : gate-level runs of a netlist on Poppy
# =============================================================================
# Usage: tools/gate.sh NETLIST OUT_DIR
# Runs the top-level single-angle job and the reset test from unknown values
# on the netlist with the kit's cell models and the project's SRAM models.
# Each run passes as a test does: exit status 0 and a TEST PASSED line.
set -euo pipefail

[ $# -eq 2 ] || { echo "usage: $0 NETLIST OUT_DIR"; exit 2; }
netlist=$1
out=$2
limit=${GATE_TIMEOUT:-3600}
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

command -v poppy >/dev/null || { echo "error: simulator 'poppy' is not on PATH"; exit 1; }
for path in "$netlist" "$cells/sg13g2_udp.v" "$cells/sg13g2_stdcell.v"; do
  [ -f "$path" ] || { echo "error: $path is missing"; exit 1; }
done
source scripts/test_lists.sh

rm -rf "$out"
mkdir -p "$out"

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# name, file list, top, seed, plusargs. The seed of the single-angle job is
# that of its RTL line in the top-level test list.
runs=(
  "job_single_angle dv/gate/tb_top_gate.f tb_top 22 +TEST=job_single_angle"
  "reset_x dv/gate/tb_reset_x.f tb_reset_x 1"
)

failed=0
for run in "${runs[@]}"; do
  read -r name file_list top seed plusargs <<< "$run"
  log=$out/$name.log
  status=0
  start=$(date +%s)
  # Cell timing is off (-nospecify): the run checks logic, not delays
  echo "poppy sim -f $file_list $netlist -nospecify --top $top --seed $seed $plusargs" > "$log"
  # shellcheck disable=SC2086
  timeout "$limit" poppy sim -f "$file_list" "$netlist" "$cells/sg13g2_udp.v" "$cells/sg13g2_stdcell.v" \
    -nospecify --top "$top" --seed "$seed" $plusargs >> "$log" 2>&1 || status=$?
  seconds=$(( $(date +%s) - start ))
  verdict=$(log_verdict "$log" $status "$limit")
  printf '%-5s %-18s %5d s\n' "${verdict%% *}" "$name" "$seconds" | tee -a "$out/summary.txt"
  if [[ $verdict != PASS* ]]; then
    echo "      $verdict, see $log"
    failed=$((failed + 1))
  fi
done

if [ $failed -ne 0 ]; then
  echo "gate: $failed of ${#runs[@]} runs failed"
  exit 1
fi
echo "gate: ${#runs[@]} runs passed"
