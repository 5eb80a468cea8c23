#!/usr/bin/env bash
# Build and run one testbench with Verilator
set -u -o pipefail

name="$1"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"

if [ -d "dv/tb/$name" ]; then
  dir="dv/tb/$name"
elif [ -d "dv/tests/$name" ]; then
  dir="dv/tests/$name"
else
  echo "run_test: no test folder for $name"
  exit 2
fi

build="build/test/$name"
mkdir -p "$build"
log="$build/run.log"
seed="${SEED:-1}"
jobs="${BUILD_JOBS:-2}"

top="tb_$name"
if [ -f "$dir/top" ]; then
  top="$(tr -d '[:space:]' <"$dir/top")"
fi

# Share one build among tests with the same top and sources
key="$(python3 dv/scripts/build_key.py "$top" "$dir/tb.f")" || {
  echo "run_test: $name: TEST FAILED (cannot read the file list)"
  exit 1
}
obj="build/test/_obj/$key"
mkdir -p "$obj"
exec 9>"$obj.lock"
flock 9
if [ ! -x "$obj/sim" ]; then
  echo "run_test: $name: building $top"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -x-assign unique -x-initial unique -j "$jobs" \
    --top-module "$top" -Mdir "$obj" -o sim \
    -f "$dir/tb.f" >"$build/build.log" 2>&1; then
    tail -n 30 "$build/build.log"
    rm -f "$obj/sim"
    echo "run_test: $name: TEST FAILED (build error)"
    exit 1
  fi
else
  echo "run_test: $name: reusing the build of $top"
fi
flock -u 9

if [ -f "$dir/pre_run.sh" ]; then
  echo "run_test: $name: preparing inputs"
  if ! BUILD="$build" SIM="$obj/sim" bash "$dir/pre_run.sh" >"$build/pre_run.log" 2>&1; then
    tail -n 30 "$build/pre_run.log"
    echo "run_test: $name: TEST FAILED (pre_run.sh failed)"
    exit 1
  fi
fi

plusargs=""
if [ -f "$dir/plusargs" ]; then
  plusargs="$(cat "$dir/plusargs")"
fi
# Long runs add their own plusargs
plusargs="$plusargs ${PLUSARGS:-}"

echo "run_test: $name: running (seed $seed)"
# shellcheck disable=SC2086
"$obj/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" +build="$build" $plusargs 2>&1 | tee "$log"
status=${PIPESTATUS[0]}

if [ "$status" -ne 0 ]; then
  echo "run_test: $name: TEST FAILED (exit status $status)"
  exit 1
fi
if grep -q -E "TEST FAILED|%Error|%Fatal|Assertion failed|assertion .* failed" "$log"; then
  echo "run_test: $name: TEST FAILED"
  exit 1
fi
if ! grep -q "TEST PASSED" "$log"; then
  echo "run_test: $name: TEST FAILED (no pass line)"
  exit 1
fi
echo "run_test: $name: TEST PASSED"
exit 0
