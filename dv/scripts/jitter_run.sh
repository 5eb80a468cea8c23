#!/usr/bin/env bash
# Long carrier and code jitter runs of top_jitter, outside make test
set -u -o pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"

run_ms="${JITTER_MS:-2000}"
out="build/jitter"
mkdir -p "$out"

# Build the testbench and run its smoke pass once
echo "jitter_run: building top_jitter and running its smoke pass"
if ! bash dv/scripts/run_test.sh top_jitter >"$out/smoke.log" 2>&1; then
  tail -n 20 "$out/smoke.log"
  echo "jitter_run: FAILED (smoke pass)"
  exit 1
fi
sim="build/test/top_jitter/sim"
if [ ! -x "$sim" ]; then
  echo "jitter_run: FAILED (no simulator at $sim)"
  exit 1
fi

# Run each level: C/N0 in dB-Hz and the number of satellites
status=0
for level in "50 2" "25 24"; do
  set -- $level
  log="$out/cn0_$1.log"
  echo "jitter_run: $1 dB-Hz on $2 channels for $run_ms ms, log in $log"
  "$sim" +verilator+rand+reset+2 +verilator+seed+1 +build="$out" +jitter_long \
    +jitter_ms="$run_ms" +jitter_settle_ms=100 +jitter_cn0="$1" +jitter_sats="$2" >"$log" 2>&1
  grep -E "^top_jitter: (carrier|code|[0-9]+ records)|ERROR" "$log"
  if grep -q "TEST PASSED" "$log" && ! grep -q -E "TEST FAILED|%Error|Assertion failed" "$log"; then
    echo "jitter_run: $1 dB-Hz PASSED"
  else
    echo "jitter_run: $1 dB-Hz FAILED"
    status=1
  fi
done
exit $status
