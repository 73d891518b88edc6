#!/usr/bin/env bash
# Equivalence of a routed netlist and its RTL
set -uo pipefail

top=$1
synthdir=$2
netlist=$3
outdir=$4
budget=${EQUIV_BUDGET_S:-3600}
threads=${EQUIV_THREADS:-3}

if ! command -v eqcheck > /dev/null; then
  echo "equiv: FAILED, eqcheck is not on PATH"
  exit 1
fi
libdir=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
for file in "$synthdir/reference.v" "$synthdir/reference.v.boxes" "$netlist"; do
  if [ ! -s "$file" ]; then
    echo "equiv: FAILED, $file is missing"
    exit 1
  fi
done

# The checker refuses links and inputs in its working folder, so the inputs
# are copied one folder below it
rm -rf "$outdir"
mkdir -p "$outdir/inputs"
cp "$synthdir/reference.v" "$synthdir/reference.v.boxes" "$outdir/inputs/"
cp "$netlist" "$outdir/inputs/routed.v"
cp -r "$synthdir/stages" "$outdir/inputs/stages"

# Name the slow-corner cells and the Liberty model of each macro the netlist holds
libs="'$libdir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz', '$libdir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz',"
libs+=" '$libdir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz', '$libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib',"
libs+=" '$libdir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz'"
for macro in $(grep -oE '^\s*fake(ram|regfile)[0-9a-z_]+' "$netlist" | sort -u); do
  libs+=", '$libdir/$macro.lib'"
done

cat > "$outdir/job.yaml" <<JOB
input_paths:
  - ['inputs/reference.v', 'inputs/reference.v.boxes']
  - ['inputs/routed.v', 'inputs/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['inputs/stages']
budget_wall_s: $budget
threads: $threads
report_json: report.json
log_file: eqcheck.log
JOB

echo "equiv: $top routed netlist against its RTL, budget $budget s"
start=$(date +%s)
(cd "$outdir" && eqcheck --config job.yaml > run.log 2>&1)
status=$?
echo "equiv: eqcheck finished in $(($(date +%s) - start)) s with exit $status"
tail -3 "$outdir/run.log"
case $status in
  0) echo "equiv: passed, $top routed netlist equals its RTL" ;;
  1) echo "equiv: FAILED, not equivalent (see $outdir/run.log)" ;;
  2) echo "equiv: FAILED, no answer within the budget (see $outdir/run.log)" ;;
  *) echo "equiv: FAILED, eqcheck could not run or refused an input, exit $status (see $outdir/run.log)" ;;
esac
exit $status
