#!/usr/bin/env bash
# Run every test and summarize, listed known failures do not fail the suite
set -u -o pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"

known_file="dv/known_failures.txt"
cores="$(nproc 2>/dev/null || echo 2)"
jobs="${TEST_JOBS:-$(( cores > 3 ? cores / 2 : 2 ))}"
mkdir -p build/test

is_known() {
  grep -v '^\s*#' "$known_file" 2>/dev/null | awk '{print $1}' | grep -qx "$1"
}

if [ "$#" -eq 0 ]; then
  echo "run_suite: no tests found"
  exit 1
fi

echo "run_suite: $# tests, $jobs at a time"
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c \
  'bash dv/scripts/run_test.sh {} > build/test/{}.out 2>&1; echo $? > build/test/{}.status; tail -n 1 build/test/{}.out'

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
echo "$passed passed, $failed failed"
if [ "$failed" -ne 0 ]; then
  exit 1
fi
exit 0
