#!/usr/bin/env bash
# Run every test and summarize, listed known failures do not fail the suite
set -u -o pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"

known_file="dv/known_failures.txt"
seconds_file="dv/test_seconds.txt"
cores="$(nproc 2>/dev/null || echo 2)"
# Run one simulation per processor, every simulation is single-threaded
jobs="${TEST_JOBS:-$(( cores > 2 ? cores : 2 ))}"
mkdir -p build/test

is_known() {
  grep -v '^\s*#' "$known_file" 2>/dev/null | awk '{print $1}' | grep -qx "$1"
}

is_top_level() {
  [ -f "dv/tests/$1/tb.f" ] && grep -q "bul_tb_harness.sv" "dv/tests/$1/tb.f"
}

# Print the expected processor seconds of a test
expected_seconds() {
  local listed
  listed="$(awk -v name="$1" '!/^#/ && $1 == name { print $2; exit }' "$seconds_file" 2>/dev/null)"
  if [ -n "$listed" ]; then
    echo "$listed"
  elif is_top_level "$1"; then
    echo 300
  else
    echo 60
  fi
}

# Print the tests given on standard input, longest first
longest_first() {
  local t
  while read -r t; do
    [ -n "$t" ] && echo "$(expected_seconds "$t") $t"
  done | sort -k1,1nr -k2,2 | awk '{print $2}'
}

if [ "$#" -eq 0 ]; then
  echo "run_suite: no tests found"
  echo "0 passed, 1 failed"
  exit 1
fi

unit=()
top=()
for t in "$@"; do
  if is_top_level "$t"; then top+=("$t"); else unit+=("$t"); fi
  rm -f "build/test/$t.status" "build/test/$t.seconds" "build/test/$t/coverage.dat"
done

# Name the tests of this run for make coverage
printf '%s\n' "$@" >build/test/suite_tests.txt
mapfile -t unit < <(printf '%s\n' "${unit[@]}" | longest_first)
mapfile -t top < <(printf '%s\n' "${top[@]}" | longest_first)
echo "run_suite: $# tests ($((${#top[@]})) in the combined top-level build), $jobs at a time, longest first"

# Start the combined top-level build at once, it is the longest single step
built="build/test/combined_build.done"
rm -f "$built"
if [ "${#top[@]}" -gt 0 ]; then
  (
    start=$SECONDS
    BUILD_ONLY=1 BUILD_JOBS="$jobs" bash dv/scripts/run_test.sh "${top[0]}" \
      >build/test/combined_build.out 2>&1
    echo "run_suite: combined top-level build done in $((SECONDS - start)) s"
    touch "$built"
  ) &
else
  touch "$built"
fi

# Run one test in the background, recording its status and wall time
launch() {
  local t="$1" niceness="$2"
  (
    start=$SECONDS
    nice -n "$niceness" bash dv/scripts/run_test.sh "$t" >"build/test/$t.out" 2>&1
    echo $? >"build/test/$t.status"
    echo $((SECONDS - start)) >"build/test/$t.seconds"
    tail -n 1 "build/test/$t.out"
  ) &
  running+=($!)
}

# While the combined build runs, start unit tests at a lower priority so that
# the build gets the processors first. Once it is done, start whichever test
# is longest. A top-level test started early waits for the build.
running=()
while [ "${#unit[@]}" -gt 0 ] || [ "${#top[@]}" -gt 0 ]; do
  if [ "${#running[@]}" -lt "$jobs" ]; then
    if [ ! -f "$built" ] && [ "${#unit[@]}" -gt 0 ]; then
      launch "${unit[0]}" 10
      unit=("${unit[@]:1}")
    elif [ "${#top[@]}" -eq 0 ] || { [ "${#unit[@]}" -gt 0 ] &&
      [ "$(expected_seconds "${unit[0]}")" -gt "$(expected_seconds "${top[0]}")" ]; }; then
      launch "${unit[0]}" 0
      unit=("${unit[@]:1}")
    else
      launch "${top[0]}" 0
      top=("${top[@]:1}")
    fi
    continue
  fi
  sleep 1
  still=()
  for pid in "${running[@]}"; do
    if kill -0 "$pid" 2>/dev/null; then still+=("$pid"); fi
  done
  running=("${still[@]}")
done
wait

# Summarize, with each test's wall time including any wait for the build
passed=0
failed=0
known=0
times="build/test/seconds.txt"
echo "# Wall seconds of each test in the last make test" >"$times"
for t in "$@"; do
  status="$(cat "build/test/$t.status" 2>/dev/null || echo 1)"
  seconds="$(cat "build/test/$t.seconds" 2>/dev/null || echo "?")"
  echo "$t $seconds" >>"$times"
  if [ "$status" -eq 0 ]; then
    echo "run_suite: $t passed in $seconds s"
    if is_known "$t"; then
      echo "run_suite: note: $t passed but is listed in $known_file"
    fi
    passed=$((passed + 1))
  elif is_known "$t"; then
    echo "run_suite: $t FAILED in $seconds s (known issue, see $known_file)"
    known=$((known + 1))
  else
    echo "run_suite: $t FAILED in $seconds s"
    tail -n 20 "build/test/$t.out"
    failed=$((failed + 1))
  fi
done

echo "run_suite: $known known failures, listed in $known_file and not counted below"
echo "run_suite: $SECONDS s in all"
echo "$passed passed, $failed failed"
if [ "$failed" -ne 0 ]; then
  exit 1
fi
exit 0
