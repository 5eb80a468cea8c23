#!/usr/bin/env bash
# Lint each shipped build with Verilator and slang
set -u -o pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"
build="build/lint"
mkdir -p "$build"
status=0

# Check that the tools are there
for tool in verilator slang; do
  if ! command -v "$tool" >/dev/null; then
    echo "lint: $tool not found"
    exit 1
  fi
done

sram_models="$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog"

echo "lint: verilator -Wall, simulation build"
if ! verilator --lint-only -Wall syn/lint_waivers.vlt -f rtl/bul_sim.f \
  --top-module bul_baseband >"$build/verilator_sim.log" 2>&1; then
  cat "$build/verilator_sim.log"
  echo "lint: verilator simulation build FAILED"
  status=1
fi

echo "lint: slang, simulation build"
if ! slang --top bul_baseband -f rtl/bul_sim.f >"$build/slang_sim.log" 2>&1; then
  cat "$build/slang_sim.log"
  echo "lint: slang simulation build FAILED"
  status=1
elif grep -q "warning:" "$build/slang_sim.log"; then
  cat "$build/slang_sim.log"
  echo "lint: slang simulation build has warnings"
  status=1
fi

echo "lint: slang, synthesis build with the SRAM macro models"
if [ ! -d "$sram_models" ]; then
  echo "lint: SRAM macro models not found under \$PDK_ROOT"
  status=1
elif ! slang --top bul_baseband -DBUL_SYNTH -f rtl/bul_syn.f \
  "$sram_models"/RM_IHPSG13_1P_1024x64_c2_bm_bist.v \
  "$sram_models"/RM_IHPSG13_1P_1024x32_c2_bm_bist.v \
  "$sram_models"/RM_IHPSG13_1P_64x64_c2_bm_bist.v \
  "$sram_models"/RM_IHPSG13_1P_256x64_c2_bm_bist.v \
  "$sram_models"/RM_IHPSG13_2P_1024x32_c2_bm_bist.v \
  "$sram_models"/RM_IHPSG13_2P_512x32_c2_bm_bist.v \
  "$sram_models"/RM_IHPSG13_2P_256x32_c2_bm_bist.v \
  "$sram_models"/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  "$sram_models"/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
  >"$build/slang_syn.log" 2>&1; then
  cat "$build/slang_syn.log"
  echo "lint: slang synthesis build FAILED"
  status=1
fi

if [ "$status" -eq 0 ]; then
  echo "lint: PASSED"
else
  echo "lint: FAILED"
fi
exit "$status"
