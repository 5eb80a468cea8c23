#!/usr/bin/env bash
# Run every test and summarize, listed known failures do not fail the suite
set -u -o pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"

known_file="dv/known_failures.txt"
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

if [ "$#" -eq 0 ]; then
  echo "run_suite: no tests found"
  echo "0 passed, 1 failed"
  exit 1
fi

# Start the combined top-level build at once, it is the longest single step
unit=()
top=()
for t in "$@"; do
  if is_top_level "$t"; then top+=("$t"); else unit+=("$t"); fi
  rm -f "build/test/$t.status"
done
echo "run_suite: $# tests ($((${#top[@]})) in the combined top-level build), $jobs at a time"
if [ "${#top[@]}" -gt 0 ]; then
  (
    start=$SECONDS
    BUILD_ONLY=1 BUILD_JOBS="$jobs" bash dv/scripts/run_test.sh "${top[0]}" \
      >build/test/combined_build.out 2>&1
    echo "run_suite: combined top-level build done in $((SECONDS - start)) s"
  ) &
fi

# Run the unit tests first at a lower priority, so that the combined build on
# the critical path gets the processors first. The top-level tests wait for it.
printf '10 %s\n' "${unit[@]}" | sed '/^10 $/d' >build/test/order.txt
printf '0 %s\n' "${top[@]}" | sed '/^0 $/d' >>build/test/order.txt
xargs -P "$jobs" -L 1 bash -c \
  'nice -n "$0" bash dv/scripts/run_test.sh "$1" > "build/test/$1.out" 2>&1; echo $? > "build/test/$1.status"; tail -n 1 "build/test/$1.out"' \
  <build/test/order.txt
wait

passed=0
failed=0
known=0
for t in "$@"; do
  status="$(cat "build/test/$t.status" 2>/dev/null || echo 1)"
  if [ "$status" -eq 0 ]; then
    if is_known "$t"; then
      echo "run_suite: note: $t passed but is listed in $known_file"
    fi
    passed=$((passed + 1))
  elif is_known "$t"; then
    echo "run_suite: $t FAILED (known issue, see $known_file)"
    known=$((known + 1))
  else
    echo "run_suite: $t FAILED"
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
