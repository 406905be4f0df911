#!/usr/bin/env bash
# =============================================================================
# elab.sh : gatesyn lint of one build, failing on any finding
# =============================================================================
# Usage: tools/elab.sh <top> <filelist> <log> [NAME=VALUE ...]
set -euo pipefail

top=$1
filelist=$2
log=$3
shift 3

command -v gatesyn >/dev/null || { echo "error: synthesis tool 'gatesyn' is not on PATH"; exit 1; }
[ -f "$filelist" ] || { echo "error: file list $filelist is missing"; exit 1; }

# Macro models are trusted and kept as black boxes
macro_options=()
for model in rtl/macros/*.sv; do
  macro_options+=(--ours "$model")
  name=$(basename "$model" .sv)
  [[ $name == RM_* ]] && macro_options+=(--blackbox "$name")
done

parameters=()
for parameter in "$@"; do
  parameters+=(-G "$parameter")
done

mkdir -p "$(dirname "$log")"
status=0
gatesyn lint --top "$top" --rules chip --no-latches "${parameters[@]}" "${macro_options[@]}" \
  -f "$filelist" > "$log" 2>&1 || status=$?

findings=$(grep -E '^(Warning|ERROR|Error)' "$log" || true)
if [ $status -ne 0 ] || [ -n "$findings" ]; then
  echo "$findings"
  echo "elab: $top from $filelist failed (exit $status), see $log"
  exit 1
fi
echo "elab: $top from $filelist clean"
