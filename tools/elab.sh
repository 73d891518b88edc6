#!/usr/bin/env bash
# Synthesis read-in check
set -uo pipefail

top=$1
list=$2
outdir=$3
mkdir -p "$outdir"
log=$outdir/elab.log

if ! command -v gatesyn > /dev/null; then
  echo "elab: FAILED, gatesyn is not on PATH"
  exit 1
fi

# Read the macro models as trusted black boxes, the rest as design
macro_args=()
: > "$outdir/design.f"
while read -r line; do
  case $line in
    rtl/asap7/fakeram*.sv | rtl/asap7/fakeregfile*.sv)
      macro_args+=(--ours "$line" --blackbox "$(basename "$line" .sv)")
      ;;
    *)
      echo "$line" >> "$outdir/design.f"
      ;;
  esac
done < "$list"

echo "elab $top with $(wc -l < "$outdir/design.f") list entries and $((${#macro_args[@]} / 4)) macro models"
gatesyn lint --top "$top" --rules chip --no-latches "${macro_args[@]}" -f "$outdir/design.f" > "$log" 2>&1
status=$?

# Judge the report
if ! grep -q '^generated-by: gatesyn' "$log"; then
  echo "elab: FAILED, no report from gatesyn (see $log)"
  exit 1
fi
errors=$(grep -c '^ERROR' "$log")
warnings=$(grep -c '^Warning' "$log")
grep -E '^(ERROR|Warning)' "$log"
if [ "$status" -ne 0 ] && [ "$errors" -eq 0 ]; then
  echo "elab: FAILED, gatesyn exited $status without a finding it could name (see $log)"
  exit 1
fi
if [ "$status" -ne 0 ] || [ "$errors" -ne 0 ]; then
  echo "elab: FAILED, $errors errors, $warnings warnings (see $log)"
  exit 1
fi
echo "elab: passed, no latch, loop, undriven or multiply driven net; $warnings warnings"
