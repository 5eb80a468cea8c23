#!/usr/bin/env bash
# Detection probability: float P_D sweep, then RTL trials at the C/N0 of P_D 0.95
set -u -o pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"
float_trials="${FLOAT_TRIALS:-100}"
rtl_trials="${RTL_TRIALS:-200}"
per_sim="${TRIALS_PER_SIM:-8}"
jobs="${DETECTION_JOBS:-2}"
levels="${FLOAT_CN0:-34 35 36 37 38 39 40}"
out="build/detection"
mkdir -p "$out"

# Build the combined simulator and run the smoke trials once
if ! bash dv/scripts/run_test.sh top_detection >"$out/smoke.log" 2>&1; then
  echo "detection: the smoke run of top_detection failed, see $out/smoke.log"
fi
sim="build/test/top_detection/sim"
if [ ! -x "$sim" ]; then
  echo "detection: FAILED (no simulator)"
  exit 1
fi

# Measure the float P_D of the same 2-bit captures at each C/N0
: >"$out/float.txt"
for cn0 in $levels; do
  dir="$out/float_$cn0"
  mkdir -p "$dir"
  echo "detection: float search of $float_trials captures at $cn0 dB-Hz"
  if ! "$sim" +gen_search +cn0="$cn0" +trials="$float_trials" +build="$dir" >"$dir/gen.log" 2>&1; then
    echo "detection: FAILED (capture generation at $cn0 dB-Hz)"
    exit 1
  fi
  hits=0
  for ((t = 0; t < float_trials; t++)); do
    python3 dv/scripts/float_search.py --capture "$dir/capture_$t.txt" --grid "$dir/grid_$t.json" \
      --out "$dir/float_$t.txt" >/dev/null || { echo "detection: FAILED (float search)"; exit 1; }
    # A trial is detected when the peak within 1.5 cells of the truth beats the threshold
    if awk '$1 == "probe" && $5 > 1018 / 256 { found = 1 } END { exit !found }' "$dir/float_$t.txt"; then
      hits=$((hits + 1))
    fi
  done
  echo "$cn0 $hits $float_trials" >>"$out/float.txt"
  predicted="$(python3 dv/scripts/detection_stats.py --blocks 4 --k-ms 1 --cells 64 --cn0 "$cn0" \
    --out "$dir/stats.json" | sed -n 's/.*P_D \([0-9.]*\).*/\1/p')"
  echo "detection: $cn0 dB-Hz: float P_D $hits/$float_trials, chi-square prediction $predicted"
done

# Interpolate the C/N0 of P_D 0.95
target="$(python3 - "$out/float.txt" <<'PY'
import sys
rows = [tuple(map(float, line.split())) for line in open(sys.argv[1]) if line.strip()]
points = [(c, h / n) for c, h, n in rows]
for (c0, p0), (c1, p1) in zip(points, points[1:]):
    if p0 < 0.95 <= p1:
        print(f"{c0 + (0.95 - p0) * (c1 - c0) / (p1 - p0):.2f}")
        break
else:
    print("none")
PY
)"
if [ "$target" = "none" ]; then
  echo "detection: FAILED (the float P_D does not cross 0.95 over $levels dB-Hz)"
  exit 1
fi
echo "detection: the float search reaches P_D 0.95 at $target dB-Hz"

# Run the RTL trials in parallel, each simulation on its own seed
sims=$(((rtl_trials + per_sim - 1) / per_sim))
seq 1 "$sims" | xargs -P "$jobs" -I{} bash -c \
  "'$sim' +cn0=$target +trials=$per_sim +trial_seed={} +build=$out/rtl_{} >$out/rtl_{}.log 2>&1"
detected=$(cat "$out"/rtl_*.log | grep -c "^DETECTION .* detected 1") || true
ran=$(cat "$out"/rtl_*.log | grep -c "^DETECTION ") || true
failed=$(grep -L "TEST PASSED" "$out"/rtl_*.log | wc -l)
predicted="$(python3 dv/scripts/detection_stats.py --blocks 4 --k-ms 1 --cells 64 --cn0 "$target" \
  --out "$out/stats.json" | sed -n 's/.*P_D \([0-9.]*\).*/\1/p')"
echo "detection: RTL detected $detected of $ran trials at $target dB-Hz, $failed simulations not passed"
echo "detection: at $target dB-Hz: float P_D 0.95 (interpolated), RTL $detected/$ran, chi-square prediction $predicted"
if [ "$ran" -lt "$rtl_trials" ] || [ "$failed" -ne 0 ]; then
  echo "detection: FAILED (trials missing or records differ from the reference model)"
  exit 1
fi
if [ $((detected * 10)) -lt $((ran * 9)) ]; then
  echo "detection: FAILED (below 0.90)"
  exit 1
fi
echo "detection: PASSED"
