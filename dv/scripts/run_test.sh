#!/usr/bin/env bash
# Build and run one testbench with Verilator
#
# Usage: dv/scripts/run_test.sh <name>, with BUILD_ONLY=1 to build and stop.
# RUN_LABEL=<label> keeps the run's files in build/test/<name>-<label>, so that
# several runs of one test can go at once.
# A top-level test (a folder under dv/tests whose tb.f names the harness) runs
# in the combined build of every top-level test, with +test=<name> choosing
# its module. TEST_BUILD=own builds it alone instead. Unit testbenches and
# other tests build on their own, shared among tests with the same sources.
# UNIT_OPT sets the optimization of a unit build's model, for example -O2.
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

build="build/test/$name${RUN_LABEL:+-$RUN_LABEL}"
mkdir -p "$build" build/test/_obj
log="$build/run.log"
seed="${SEED:-1}"
jobs="${BUILD_JOBS:-2}"
start=$SECONDS

module="tb_$name"
if [ -f "$dir/top" ]; then
  module="$(tr -d '[:space:]' <"$dir/top")"
fi

# Pick the combined build for top-level tests
top="$module"
file_list="$dir/tb.f"
harness=""
if [[ "$dir" == dv/tests/* ]] && grep -q "bul_tb_harness.sv" "$dir/tb.f"; then
  harness=1
fi
if [ "${TEST_BUILD:-combined}" != "own" ] && [ -n "$harness" ]; then
  top="bul_tb_top"
  file_list="$(bash dv/scripts/top_file_list.sh)" || {
    echo "run_test: $name: TEST FAILED (cannot form the combined file list)"
    exit 1
  }
fi

# Options of every build. Top-level builds compile the hot code with -O2 and
# let X assignments take the fastest value, which took 18% off the processor
# time of top_track. Every build compiles Verilator's own runtime, which holds
# the timing scheduler, with -O2 instead of -Os, so that one compiled copy
# serves all builds through the cache. Initial values stay random
# (-x-initial unique).
options=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  -x-assign unique -x-initial unique)
if [ -n "$harness" ]; then
  # shellcheck disable=SC2206
  options+=(${TOP_SIM_OPTIONS--MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 -x-assign fast})
else
  options+=(-MAKEFLAGS OPT_GLOBAL=-O2)

  # Unit builds compile the model without optimization, because most unit
  # runs take seconds. The units whose runs take tens of seconds or
  # more keep Verilator's -Os, as -O1 gave no clear gain over build and run.
  case "$name" in
    corr_lane | corr_lane_zero | search_scheduler | dfe) model_opt=-Os ;;
    *) model_opt=-O0 ;;
  esac
  options+=(-MAKEFLAGS "OPT_FAST=${UNIT_OPT:-$model_opt}")

  # Compile each generated file on its own, as the mutant copies do, so that
  # a copy reuses every file its mutant leaves unchanged
  options+=(--output-groups "${BUILD_GROUPS:-0}")
fi

# Count RTL lines and branches and the testbench's cover points with
# COVERAGE=1, as make coverage sets it. Each run writes its own coverage.dat.
# The cover point monitor binds into the top, so it follows the file list.
# make test leaves the counters out, because they make a top-level run 1.78
# times slower and the combined build far longer.
coverage="${COVERAGE:-0}"
coverage_files=()
if [ "$coverage" != "0" ]; then
  options+=(--coverage-line --coverage-user)
  coverage_files+=(dv/coverage/coverage.vlt)
  if [ -n "$harness" ]; then
    coverage_files+=(dv/coverage/bul_cover_points.sv)
  fi
fi

# Compile through one cache under build/, so that Verilator's runtime is
# compiled once for every build and the mutant copies reuse the unit builds
if [ -z "${OBJCACHE:-}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR="${CCACHE_DIR:-$root/build/ccache}"
  export CCACHE_BASEDIR="${CCACHE_BASEDIR:-$root}"
  export CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  export CCACHE_MAXSIZE=4G
fi

# Share one build among tests with the same top, sources and options
key="$(python3 dv/scripts/build_key.py "$top" "$file_list" "${options[@]}" "${coverage_files[@]}")" || {
  echo "run_test: $name: TEST FAILED (cannot read the file list)"
  exit 1
}
obj="build/test/_obj/$key"
mkdir -p "$obj"
exec 9>"$obj.lock"
flock 9
if [ ! -x "$obj/sim" ]; then
  echo "run_test: $name: building $top"
  build_start=$SECONDS
  if ! verilator "${options[@]}" -j "$jobs" \
    --top-module "$top" -Mdir "$obj" -o sim \
    -f "$file_list" "${coverage_files[@]}" >"$obj/build.log" 2>&1; then
    cp "$obj/build.log" "$build/build.log"
    tail -n 30 "$build/build.log"
    rm -f "$obj/sim"
    echo "run_test: $name: TEST FAILED (build error)"
    exit 1
  fi
  echo "run_test: $name: built $top in $((SECONDS - build_start)) s"
else
  echo "run_test: $name: reusing the build of $top"
fi
cp "$obj/build.log" "$build/build.log" 2>/dev/null
flock -u 9
if [ -n "${BUILD_ONLY:-}" ]; then
  exit 0
fi

# Give pre_run.sh a simulator that already selects this test. Its runs only
# prepare inputs, so their coverage goes to a file that make coverage skips.
selection="+test=${module#tb_}"
printf '#!/usr/bin/env bash\nexec "%s" %s +verilator+coverage+file+%s "$@"\n' "$root/$obj/sim" \
  "$selection" "$root/$build/pre_run_coverage.dat" >"$build/sim"
chmod +x "$build/sim"

if [ -f "$dir/pre_run.sh" ]; then
  echo "run_test: $name: preparing inputs"
  if ! BUILD="$build" SIM="$build/sim" bash "$dir/pre_run.sh" >"$build/pre_run.log" 2>&1; then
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
run_start=$SECONDS
rm -f "$build/coverage.dat"
# shellcheck disable=SC2086
"$obj/sim" "$selection" +verilator+rand+reset+2 +verilator+seed+"$seed" +build="$build" \
  +verilator+coverage+file+"$build/coverage.dat" $plusargs 2>&1 | tee "$log"
status=${PIPESTATUS[0]}
timing="run $((SECONDS - run_start)) s, total $((SECONDS - start)) s"

if [ "$status" -ne 0 ]; then
  echo "run_test: $name: TEST FAILED (exit status $status, $timing)"
  exit 1
fi
if grep -q -E "TEST FAILED|%Error|%Fatal|Assertion failed|assertion .* failed" "$log"; then
  echo "run_test: $name: TEST FAILED ($timing)"
  exit 1
fi
if ! grep -q "TEST PASSED" "$log"; then
  echo "run_test: $name: TEST FAILED (no pass line, $timing)"
  exit 1
fi
echo "run_test: $name: TEST PASSED ($timing)"
exit 0
