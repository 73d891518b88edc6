#!/usr/bin/env bash
# Netlist smoke test
set -uo pipefail

list=$1
top=$2
test_dir=$3
outdir=$4
seeds=$5
timeout_s=$6
start=${7:-random}

if ! command -v poppy > /dev/null; then
  echo "gate smoke: FAILED, poppy is not on PATH"
  exit 1
fi

# Read the test's scripts and clock limit from its config
cfg=$test_dir/test.cfg
key() {
  sed -n "s/^$1=//p" "$cfg" | head -1
}
gen=$(key gen)
check=$(key check)
cycles=$(key cycles)
if [ -z "$gen" ] || [ -z "$check" ] || [ -z "$cycles" ]; then
  echo "gate smoke: FAILED, $cfg lacks gen=, check= or cycles="
  exit 1
fi
export PYTHONPATH=$PWD/dv:$PWD/dv/model${PYTHONPATH:+:$PYTHONPATH}

# Start every flop's sequential table from a random value drawn from the seed.
# The test's own start, the trial two-state mode over all of cor_top, had not
# finished compiling the netlist after 25 minutes at 5.5 GB, where a four-state
# compile takes about 2 minutes. The macro models' arrays are no sequential
# tables, so their models fill them with random words under a define.
case $start in
  random) start_args="-initreg random:SEED -D COR_MACRO_RANDOM_START" ;;
  unknown) start_args="" ;;
  *)
    echo "gate smoke: FAILED, unknown start '$start'"
    exit 1
    ;;
esac

mkdir -p "$outdir"
failed=0
for seed in $seeds; do
  run=$outdir/seed$seed
  rm -rf "$run"
  mkdir -p "$run"
  log=$run/sim.log
  echo "gate smoke: $top seed $seed from a $start start, log in $log"
  begin=$(date +%s)

  # Write the stimulus and script
  if ! python3 "$gen" "$run" "$seed" > "$run/gen.log" 2>&1; then
    echo "gate smoke: FAILED seed $seed, the generator failed (see $run/gen.log)"
    failed=1
    continue
  fi

  # Simulate the netlist
  timeout "$timeout_s" poppy sim --threads 1 --build-threads 2 -f "$list" --top "$top" --seed "$seed" \
    ${start_args//SEED/$seed} +outdir="$(realpath "$run")" +seed="$seed" +max_cycles="$cycles" > "$log" 2>&1
  status=$?
  echo "gate smoke: simulated seed $seed in $(($(date +%s) - begin)) s with exit $status"
  if [ "$status" -eq 124 ]; then
    echo "gate smoke: FAILED seed $seed, no end within $timeout_s s"
    failed=1
    continue
  fi
  if [ "$status" -ne 0 ] || grep -qE '^(ERROR|FATAL)' "$log" || grep -q 'TEST FAILED' "$log" \
    || ! grep -q '^TEST PASSED' "$log"; then
    grep -E '^(ERROR|FATAL)|TEST FAILED' "$log" | head -10
    echo "gate smoke: FAILED seed $seed (see $log)"
    failed=1
    continue
  fi

  # Judge the frames and registers against the model
  if ! python3 "$check" "$run" "$seed" > "$run/check.log" 2>&1; then
    grep -E ': FAIL' "$run/check.log" | head -10 || tail -n 1 "$run/check.log"
    echo "gate smoke: FAILED seed $seed, the check failed (see $run/check.log)"
    failed=1
    continue
  fi
  echo "gate smoke: seed $seed passed in $(($(date +%s) - begin)) s"
done

if [ "$failed" -ne 0 ]; then
  echo "gate smoke: FAILED"
  exit 1
fi
echo "gate smoke: passed"
