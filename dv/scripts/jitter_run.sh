#!/usr/bin/env bash
# Long carrier and code jitter runs of top_jitter, outside make test
set -u -o pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"

# Each run is level:satellites[:milliseconds], with its own seed from JITTER_FIRST_SEED up,
# and runs in parallel. JITTER_POOL names error files of earlier runs, on other seeds, to
# pool with these. JITTER_SETTLE_MS is the test plan's settling time, and JITTER_TRACE=1
# writes each run's loop trace for dv/scripts/loop_replay.py.
run_ms="${JITTER_MS:-2000}"
runs="${JITTER_RUNS:-50:24 25:24}"
jobs="${JITTER_JOBS:-2}"
first_seed="${JITTER_FIRST_SEED:-1}"
settle_ms="${JITTER_SETTLE_MS:-960}"
out="${JITTER_OUT:-build/jitter}"
mkdir -p "$out"

# Build the testbench alone and run its smoke pass once, unless JITTER_SMOKE is 0
if [ "${JITTER_SMOKE:-1}" != 0 ]; then
  echo "jitter_run: building top_jitter and running its smoke pass"
  if ! TEST_BUILD=own bash dv/scripts/run_test.sh top_jitter >"$out/smoke.log" 2>&1; then
    tail -n 20 "$out/smoke.log"
    echo "jitter_run: FAILED (smoke pass)"
    exit 1
  fi
else
  echo "jitter_run: smoke pass skipped, using the existing build"
fi
sim="build/test/top_jitter/sim"
if [ ! -x "$sim" ]; then
  echo "jitter_run: FAILED (no simulator at $sim)"
  exit 1
fi

# Start the runs, at most jobs at a time, each writing its error samples
seed=$((first_seed - 1))
files=()
pids=()
logs=()
for run in $runs; do
  seed=$((seed + 1))
  IFS=: read -r cn0 sats length <<<"$run"
  length="${length:-$run_ms}"
  log="$out/run_${seed}.log"
  errors="$out/errors_${seed}.txt"
  trace=()
  if [ -n "${JITTER_TRACE:-}" ]; then
    trace=(+jitter_loop_trace="$out/trace_${seed}.txt")
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    sleep 10
  done
  echo "jitter_run: run $seed, $cn0 dB-Hz on $sats channels for $length ms, log in $log"

  # Give each run its own session, because the kernel shares the processor among sessions
  # and the runs would otherwise split one share
  nice -n 10 setsid "$sim" +verilator+rand+reset+2 +verilator+seed+"$seed" +build="$out" +jitter_long \
    +jitter_no_model +jitter_seed="$seed" +jitter_errors="$errors" +jitter_ms="$length" \
    +jitter_settle_ms="$settle_ms" +jitter_cn0="$cn0" +jitter_sats="$sats" "${trace[@]}" >"$log" 2>&1 &
  pids+=($!)
  logs+=("$log")
  files+=("$errors")
done

# Wait for every run and check that it ended cleanly
status=0
for i in "${!pids[@]}"; do
  wait "${pids[$i]}"
  log="${logs[$i]}"
  grep -E "^top_jitter: (carrier|code|[0-9]+ records)|ERROR" "$log"
  if grep -q "TEST PASSED" "$log" && ! grep -q -E "TEST FAILED|%Error|Assertion failed" "$log"; then
    echo "jitter_run: $log PASSED"
  else
    echo "jitter_run: $log FAILED"
    status=1
  fi
done

# Pool the runs of each level and judge them against the thermal jitter
pooled=()
for file in ${JITTER_POOL:-}; do
  if [ ! -s "$file" ]; then
    echo "jitter_run: FAILED (no error file $file to pool)"
    exit 1
  fi
  pooled+=("$file")
done
if [ "${#pooled[@]}" -gt 0 ]; then
  echo "jitter_run: pooling ${#pooled[@]} earlier runs: ${pooled[*]}"
fi
if ! python3 dv/scripts/jitter_stats.py --settle-ms "$settle_ms" "${pooled[@]}" "${files[@]}" \
  | tee "$out/stats.log"; then
  status=1
fi
exit $status
