#!/usr/bin/env bash
# Detection probability: float P_D sweep, then RTL trials at the C/N0 of P_D 0.95
#
# The float search counts a detection when the peak within 1.5 cells of the
# truth exceeds 1018/256 of the mean of all 2,048 cells of the pass, which is
# also the block's floor. The figure over the mean of the 64-cell code window
# is printed beside it. The RTL trials write their captures, and the float
# search of those same captures is printed as a paired figure.
#
# DETECTION_CN0 skips the float sweep and runs the RTL trials at the given
# C/N0, for example one interpolated by an earlier sweep. The trials capture
# through the DFE and the resampler of the block, about 50 s of processor time
# each. DETECTION_BACKDOOR=1 fills each trial's region from the reference
# capture instead, which leaves the block's own capture path out.
set -u -o pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"
float_trials="${FLOAT_TRIALS:-100}"
rtl_trials="${RTL_TRIALS:-200}"
per_sim="${TRIALS_PER_SIM:-8}"
jobs="${DETECTION_JOBS:-2}"
levels="${FLOAT_CN0:-37 38 39 40 41 42 43}"
out="${DETECTION_OUT:-build/detection}"
mkdir -p "$out"

# Search one capture in float and tell whether its peak at the truth beats the threshold
float_detected() {
  python3 dv/scripts/float_search.py --capture "$1/capture_$2.txt" --grid "$1/grid_$2.json" \
    --out "$1/float_$2.txt" >/dev/null || return 2
  awk '$1 == "probe" { seen = 1; if ($5 > 1018 / 256) found = 1 }
    END { exit seen ? !found : 2 }' "$1/float_$2.txt"
}

# Tell whether the same peak beats the threshold over the mean of the code window
window_detected() {
  awk '$1 == "window" && $5 > 1018 / 256 { found = 1 } END { exit !found }' "$1/float_$2.txt"
}

# Check for the float search's and the prediction's packages before the long run
if ! python3 -c "import numpy, scipy" 2>/dev/null; then
  echo "detection: FAILED (NumPy and SciPy are needed)"
  exit 1
fi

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
target="${DETECTION_CN0:-}"
if [ -n "$target" ]; then
  levels=""
  echo "detection: float sweep skipped, RTL trials at the given $target dB-Hz"
else
  : >"$out/float.txt"
fi
for cn0 in $levels; do
  dir="$out/float_$cn0"
  mkdir -p "$dir"
  echo "detection: float search of $float_trials captures at $cn0 dB-Hz"
  if ! "$sim" +gen_search +cn0="$cn0" +trials="$float_trials" +build="$dir" >"$dir/gen.log" 2>&1; then
    echo "detection: FAILED (capture generation at $cn0 dB-Hz)"
    exit 1
  fi
  hits=0
  window_hits=0
  for ((t = 0; t < float_trials; t++)); do
    float_detected "$dir" "$t"
    case $? in
      0) hits=$((hits + 1)) ;;
      1) ;;
      *) echo "detection: FAILED (float search of $dir/capture_$t.txt)"; exit 1 ;;
    esac
    ! window_detected "$dir" "$t" || window_hits=$((window_hits + 1))
  done
  echo "$cn0 $hits $float_trials" >>"$out/float.txt"
  predicted="$(python3 dv/scripts/detection_stats.py --blocks 4 --k-ms 1 --cells 64 --cn0 "$cn0" \
    --out "$dir/stats.json" | sed -n 's/.*P_D \([0-9.]*\).*/\1/p')"
  echo "detection: $cn0 dB-Hz: float P_D $hits/$float_trials ($window_hits over the window" \
    "mean), chi-square prediction $predicted"
done

# Interpolate the C/N0 of P_D 0.95
[ -n "$target" ] || target="$(python3 - "$out/float.txt" <<'PY'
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
if [ -z "${DETECTION_CN0:-}" ]; then
  echo "detection: the float search reaches P_D 0.95 at $target dB-Hz"
fi

# Run the RTL trials in parallel, each simulation on its own seed
sims=$(((rtl_trials + per_sim - 1) / per_sim))
fill=""
[ -z "${DETECTION_BACKDOOR:-}" ] || fill="+backdoor"
rm -f "$out"/rtl_*.log
echo "detection: $rtl_trials RTL trials in $sims simulations, $jobs at a time"
rm -rf "$out"/rtl_*/
seq 1 "$sims" | xargs -P "$jobs" -I{} bash -c \
  "mkdir -p $out/rtl_{} && '$sim' $fill +write_captures +cn0=$target +trials=$per_sim \
  +trial_seed={} +build=$out/rtl_{} >$out/rtl_{}.log 2>&1"

# Search the same captures in float for the paired figure
paired=0
paired_window=0
paired_ran=0
agreed=0
: >"$out/window_excess.txt"
for ((s = 1; s <= sims; s++)); do
  for ((t = 0; t < per_sim; t++)); do
    [ -f "$out/rtl_$s/capture_$t.txt" ] || continue
    float_detected "$out/rtl_$s" "$t"
    case $? in
      0) float_hit=1 ;;
      1) float_hit=0 ;;
      *) echo "detection: FAILED (float search of $out/rtl_$s/capture_$t.txt)"; exit 1 ;;
    esac
    paired=$((paired + float_hit))
    ! window_detected "$out/rtl_$s" "$t" || paired_window=$((paired_window + 1))
    paired_ran=$((paired_ran + 1))

    # Compare the trial's RTL decision with the float one
    rtl_hit="$(sed -n "s/^DETECTION seed $s trial $t .* detected \([01]\) .*/\1/p" "$out/rtl_$s.log")"
    [ "$rtl_hit" != "$float_hit" ] || agreed=$((agreed + 1))

    # Keep the window mean over the 2,048-cell mean, the ratio of the two peak ratios
    awk '$1 == "probe" { frame = $5 } $1 == "window" { window = $5 }
      END { printf "%.5f\n", frame / window }' "$out/rtl_$s/float_$t.txt" >>"$out/window_excess.txt"
  done
done
excess="$(awk '{ sum += $1 } END { printf "%.1f", NR ? 100 * (sum / NR - 1) : 0 }' \
  "$out/window_excess.txt")"
detected=$(cat "$out"/rtl_*.log | grep -c "^DETECTION .* detected 1") || true
ran=$(cat "$out"/rtl_*.log | grep -c "^DETECTION ") || true
failed=$(grep -L "TEST PASSED" "$out"/rtl_*.log | wc -l)
predicted="$(python3 dv/scripts/detection_stats.py --blocks 4 --k-ms 1 --cells 64 --cn0 "$target" \
  --out "$out/stats.json" | sed -n 's/.*P_D \([0-9.]*\).*/\1/p')"
echo "detection: RTL detected $detected of $ran trials at $target dB-Hz, $failed simulations not passed"
source="float P_D 0.95 interpolated by this run"
[ -z "${DETECTION_CN0:-}" ] || source="given by DETECTION_CN0"
echo "detection: at $target dB-Hz ($source): RTL $detected/$ran, chi-square prediction $predicted"
echo "detection: the float search of the RTL trials' own captures detected $paired of" \
  "$paired_ran ($paired_window over the window mean), RTL and float decisions equal in" \
  "$agreed, window mean $excess% above the 2,048-cell mean"
if [ "$ran" -lt "$rtl_trials" ] || [ "$failed" -ne 0 ] || [ "$paired_ran" -ne "$ran" ]; then
  echo "detection: FAILED (trials missing or records differ from the reference model)"
  exit 1
fi
if [ $((detected * 10)) -lt $((ran * 9)) ]; then
  echo "detection: FAILED (below 0.90)"
  exit 1
fi
echo "detection: PASSED"
