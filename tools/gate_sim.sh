#!/usr/bin/env bash
# Netlist simulation from an unknown start
set -uo pipefail

list=$1
top=$2
outdir=$3
log=$outdir/sim.log

if ! command -v poppy > /dev/null; then
  echo "gate sim: FAILED, poppy is not on PATH"
  exit 1
fi
rm -rf "$outdir"
mkdir -p "$outdir"

# Run in four states with no random start, so every register starts unknown
echo "gate sim: $top from $list, log in $log"
start=$(date +%s)
poppy sim --threads 1 --build-threads 2 -f "$list" --top "$top" --seed 1 > "$log" 2>&1
status=$?
echo "gate sim: finished in $(($(date +%s) - start)) s with exit $status"
grep -E '^gate reset:' "$log"

if [ "$status" -ne 0 ] || grep -qE '^(ERROR|FATAL)' "$log"; then
  grep -E '^(ERROR|FATAL)' "$log" | head -10
  echo "gate sim: FAILED (see $log)"
  exit 1
fi
if grep -q 'TEST FAILED' "$log" || ! grep -q '^TEST PASSED' "$log"; then
  echo "gate sim: FAILED, no TEST PASSED line (see $log)"
  exit 1
fi
echo "gate sim: passed"
