#!/usr/bin/env bash
# Elaborate the whole design in Yosys and check for latches, loops and driver faults
set -u -o pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"
build="build/elab"
mkdir -p "$build"

if ! command -v yosys >/dev/null; then
  echo "elab: yosys not found"
  exit 1
fi

files="$(grep -v '^\s*//' rtl/bul_sim.f | grep -v '^+incdir' | tr '\n' ' ')"

cat >"$build/elab.ys" <<YS
read_slang --ignore-assertions -I rtl/common $files --top bul_baseband
hierarchy -check -top bul_baseband
proc
flatten
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
stat
YS

echo "elab: reading the design"
if ! yosys -q -l "$build/elab.log" -s "$build/elab.ys" >/dev/null 2>&1; then
  grep -i -E "error|warning|found|latch" "$build/elab.log" | head -n 40
  echo "elab: FAILED"
  exit 1
fi
if grep -q -i "^warning:" "$build/elab.log"; then
  grep -i "warning" "$build/elab.log" | head -n 40
  echo "elab: FAILED (warnings)"
  exit 1
fi
echo "elab: PASSED"
