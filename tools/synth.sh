#!/usr/bin/env bash
# Full-design synthesis and timing
set -uo pipefail

list=$1
sdc=$2
outdir=$3
threads=${SYNTH_THREADS:-4}
mkdir -p "$outdir"
log=$outdir/synth.log

if ! command -v gatesyn > /dev/null; then
  echo "synth: FAILED, gatesyn is not on PATH"
  exit 1
fi
libdir=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
if [ ! -d "$libdir" ]; then
  echo "synth: FAILED, no ASAP7 Liberty folder at $libdir (set FLOW_HOME)"
  exit 1
fi

# Drop the reports of an earlier run, so that a missing one cannot pass
rm -f "$outdir"/*.txt "$outdir/cor_top.v"

echo "synth cor_top at the slow corner with $threads threads, log in $log"
start=$(date +%s)
gatesyn tools/synth.tcl "$list" "$sdc" "$outdir" "$threads" "$libdir" > "$log" 2>&1
status=$?
echo "synth: gatesyn finished in $(($(date +%s) - start)) s"

# Judge the run
if ! grep -q '^generated-by: gatesyn' "$log"; then
  echo "synth: FAILED, no report from gatesyn (see $log)"
  exit 1
fi
if [ "$status" -ne 0 ]; then
  grep -E '^ERROR' "$log"
  echo "synth: FAILED, gatesyn exited $status (see $log)"
  exit 1
fi

# A constraint that was not applied leaves the timing meaningless
if grep -E '\[SDC-[0-9]+\]' "$log"; then
  echo "synth: FAILED, a constraint of $sdc was not applied (see $log)"
  exit 1
fi

python3 tools/synth_report.py "$outdir"
