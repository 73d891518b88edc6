#!/usr/bin/env bash
# Unit synthesis for layout and equivalence
set -uo pipefail

top=$1
list=$2
sdc=$3
outdir=$4
defines=$5
threads=${SYNTH_THREADS:-3}
log=$outdir/synth.log

if ! command -v gatesyn > /dev/null; then
  echo "unit synth: FAILED, gatesyn is not on PATH"
  exit 1
fi
libdir=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
if [ ! -d "$libdir" ]; then
  echo "unit synth: FAILED, no ASAP7 Liberty folder at $libdir (set FLOW_HOME)"
  exit 1
fi

# Start from an empty folder, so that nothing of an earlier run can pass
rm -rf "$outdir"
mkdir -p "$outdir"

echo "unit synth: $top with defines '$defines', log in $log"
start=$(date +%s)
TMPDIR=/tmp gatesyn tools/unit_synth.tcl "$top" "$list" "$sdc" "$outdir" "$threads" "$libdir" "$defines" \
  > "$log" 2>&1
status=$?
echo "unit synth: gatesyn finished in $(($(date +%s) - start)) s"

# Judge the run
if ! grep -q '^generated-by: gatesyn' "$log"; then
  echo "unit synth: FAILED, no report from gatesyn (see $log)"
  exit 1
fi
if [ "$status" -ne 0 ]; then
  grep -E '^ERROR' "$log"
  echo "unit synth: FAILED, gatesyn exited $status (see $log)"
  exit 1
fi
if grep -E '\[SDC-[0-9]+\]' "$log"; then
  echo "unit synth: FAILED, a constraint of $sdc was not applied (see $log)"
  exit 1
fi
for file in "$top.v" reference.v results.txt cells.txt; do
  if [ ! -s "$outdir/$file" ]; then
    echo "unit synth: FAILED, $outdir/$file is missing"
    exit 1
  fi
done
grep -E '^(cells|registers|area|worst slack) ' "$outdir/results.txt"
echo "unit synth: done, netlist in $outdir/$top.v"
