#!/usr/bin/env bash
# Measure FFT busy on the shapes of the budget, one simulation per shape
#
# Each shape gives two figures over the command: the clocks in which the FFT
# takes an input sample (input) and the clocks with a frame in its pipeline
# (PERF_FFT_BUSY). The 90% target is judged on the input figure.
#
# Usage: dv/scripts/fft_busy_run.sh [shape ...], shapes benchmark, tracked,
# onebin4 and onebin1, all four by default. Each shape's log is
# build/test/top_fft_busy-<shape>/run.log.
set -u -o pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"

shapes=("$@")
if [ "${#shapes[@]}" -eq 0 ]; then
  shapes=(benchmark tracked onebin4 onebin1)
fi

plusargs_of() {
  case "$1" in
    benchmark) echo "+shape=benchmark" ;;
    tracked) echo "+shape=tracked" ;;
    onebin4) echo "+shape=onebin +n=4" ;;
    onebin1) echo "+shape=onebin +n=1" ;;
    *) return 1 ;;
  esac
}

# Check the shapes, then build once for all of them
for shape in "${shapes[@]}"; do
  if ! plusargs_of "$shape" >/dev/null; then
    echo "fft_busy_run: unknown shape $shape"
    exit 2
  fi
done
echo "fft_busy_run: building top_fft_busy"
if ! BUILD_ONLY=1 bash dv/scripts/run_test.sh top_fft_busy; then
  echo "fft_busy_run: build failed"
  exit 1
fi

# Start every shape in the background
mkdir -p build/test
declare -A pids
for shape in "${shapes[@]}"; do
  echo "fft_busy_run: starting $shape"
  RUN_LABEL="$shape" PLUSARGS="$(plusargs_of "$shape")" \
    bash dv/scripts/run_test.sh top_fft_busy >"build/test/fft_busy_$shape.out" 2>&1 &
  pids[$shape]=$!
done

# Summarize each shape from its log
failed=0
for shape in "${shapes[@]}"; do
  wait "${pids[$shape]}"
  status=$?
  log="build/test/top_fft_busy-$shape/run.log"
  figure="$(grep -h "input .*, target" "$log" 2>/dev/null | tail -n 1 | sed 's/^top_fft_busy: //')"
  result="$(tail -n 1 "build/test/fft_busy_$shape.out" | sed 's/^run_test: //')"
  if [ -z "$figure" ]; then
    figure="no input figure"
    status=1
  fi
  if [ "$status" -ne 0 ]; then
    failed=$((failed + 1))
  fi
  echo "fft_busy_run: $shape: $figure; $result"
done
if [ "$failed" -ne 0 ]; then
  echo "fft_busy_run: $failed of ${#shapes[@]} shapes failed, the 90% target being judged on the input figure"
  exit 1
fi
echo "fft_busy_run: every shape reached the 90% target on the input figure"
exit 0
