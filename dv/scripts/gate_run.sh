#!/usr/bin/env bash
# Run units' synthesized netlists from X in Icarus and in a top-level test
#
# Usage: dv/scripts/gate_run.sh [unit ...], units from dv/gate/units.txt.
# A missing netlist, or one older than the RTL, is synthesized first with
# syn/synth.sh.
set -u -o pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"
cells="$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog"
out="build/gate"
mkdir -p "$out"

for tool in iverilog vvp verilator yosys python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "gate: $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
if [ ! -f "$cells/sg13g2_stdcell.v" ] || [ ! -f "$cells/sg13g2_udp.v" ]; then
  echo "gate: standard-cell models not found under $cells"
  echo "0 passed, 1 failed"
  exit 1
fi

# Verilator runs the cells' functions from the PDK's Liberty file instead of
# the Verilog cell models, whose primitives it does not evaluate as Icarus
# does: with them the resampler's netlist differed from its RTL in nearly
# every clock of a random run, and matched it in Icarus
liberty="$FLOW_HOME/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib"
if ! yosys -q -p "read_liberty -ignore_miss_func $liberty; write_verilog -noattr $out/sg13g2_stdcell_liberty.v" \
  >"$out/cells.log" 2>&1; then
  cat "$out/cells.log"
  echo "gate: cannot read the cell functions from $liberty"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
fail() {
  echo "gate: $1: FAILED ($2)"
  failed=$((failed + 1))
}

while read -r unit test exempt; do
  if [ "$#" -gt 0 ] && [[ " $* " != *" $unit "* ]]; then
    continue
  fi
  netlist="build/synth/$unit/results/ihp-sg13g2/$unit/base/1_2_yosys.v"
  # Synthesize again when any RTL file is newer than the netlist
  if [ ! -f "$netlist" ] || [ -n "$(find rtl -name '*.sv' -newer "$netlist" | head -n 1)" ]; then
    echo "gate: $unit: synthesizing"
    if ! DESIGN_NAME="$unit" bash syn/synth.sh >"$out/$unit.synth.log" 2>&1; then
      fail "$unit" "synthesis, see $out/$unit.synth.log"
      continue
    fi
  fi
  work="$out/$unit"
  mkdir -p "$work"

  # Start the netlist from X in Icarus and check its outputs after reset
  echo "gate: $unit: reset from X in Icarus"
  # shellcheck disable=SC2086
  if ! python3 dv/scripts/gate_xcheck.py "$netlist" "$unit" "$work/xcheck.v" $exempt ||
    ! iverilog -g2012 -gno-specify -o "$work/xcheck" "$work/xcheck.v" "$netlist" \
      "$cells/sg13g2_udp.v" "$cells/sg13g2_stdcell.v" >"$work/xcheck.build.log" 2>&1 ||
    ! vvp -n "$work/xcheck" >"$work/xcheck.log" 2>&1; then
    fail "$unit" "reset from X did not run, see $work"
    continue
  fi
  grep "gate_xcheck:" "$work/xcheck.log"
  if ! grep -q "gate_xcheck: TEST PASSED" "$work/xcheck.log"; then
    fail "$unit" "outputs unknown after reset"
    continue
  fi

  # Build the top-level test with the netlist in place of the unit's RTL
  if ! grep -q "/$unit.sv\$" rtl/bul_sim.f; then
    fail "$unit" "no file $unit.sv in rtl/bul_sim.f"
    continue
  fi
  grep -v "/$unit.sv\$" rtl/bul_sim.f >"$work/rtl.f"
  {
    sed "s#^-f rtl/bul_sim.f\$#-f $work/rtl.f#" "dv/tests/$test/tb.f"
    printf '%s\n' "$netlist" "$out/sg13g2_stdcell_liberty.v"
  } >"$work/tb.f"
  if ! grep -q "^-f $work/rtl.f\$" "$work/tb.f"; then
    fail "$unit" "dv/tests/$test/tb.f does not include rtl/bul_sim.f"
    continue
  fi
  echo "gate: $unit: building $test with the netlist"
  build_start=$SECONDS
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -x-assign unique -x-initial unique -MAKEFLAGS OPT_FAST=-O1 -j "${BUILD_JOBS:-2}" \
    --top-module "tb_$test" -Mdir "$work/obj" -o sim -f "$work/tb.f" >"$work/build.log" 2>&1; then
    tail -n 20 "$work/build.log"
    fail "$unit" "build error, see $work/build.log"
    continue
  fi
  echo "gate: $unit: built in $((SECONDS - build_start)) s, running $test"
  plusargs=""
  if [ -f "dv/tests/$test/plusargs" ]; then
    plusargs="$(cat "dv/tests/$test/plusargs")"
  fi
  run_start=$SECONDS
  # shellcheck disable=SC2086
  "$work/obj/sim" +test="$test" +verilator+rand+reset+2 +verilator+seed+1 +build="$work" $plusargs >"$work/run.log" 2>&1
  status=$?
  tail -n 3 "$work/run.log"
  if [ "$status" -ne 0 ] || grep -q -E "TEST FAILED|%Error|%Fatal|Assertion failed" "$work/run.log" ||
    ! grep -q "TEST PASSED" "$work/run.log"; then
    fail "$unit" "$test with the netlist, see $work/run.log"
    continue
  fi
  echo "gate: $unit: PASSED (reset from X, $test in $((SECONDS - run_start)) s)"
  passed=$((passed + 1))
done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' dv/gate/units.txt)

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
