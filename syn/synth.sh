#!/usr/bin/env bash
# Synthesize for IHP SG13G2 with the OpenROAD flow and time it at the slow corner
set -u -o pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"
design="${DESIGN_NAME:-bul_baseband}"
work="$root/build/synth/$design"
mkdir -p "$work"

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth: OpenROAD flow not found (FLOW_HOME)"
  exit 1
fi

echo "synth: synthesizing $design"
if ! make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  DESIGN_NAME="$design" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-$(nproc)}" synth \
  >"$work/flow.log" 2>&1; then
  tail -n 40 "$work/flow.log"
  echo "synth: FAILED"
  exit 1
fi

results="$work/results/ihp-sg13g2/$design/base"
netlist="$results/1_2_yosys.v"
if [ ! -f "$netlist" ]; then
  echo "synth: netlist $netlist missing"
  exit 1
fi

sram_dir="$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib"
cat >"$work/sta.tcl" <<TCL
read_liberty $FLOW_HOME/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob $sram_dir/RM_IHPSG13_*_1024x64_c2_bm_bist_slow_1p08V_125C.lib \
  $sram_dir/RM_IHPSG13_*_1024x32_c2_bm_bist_slow_1p08V_125C.lib \
  $sram_dir/RM_IHPSG13_2P_512x32_c2_bm_bist_slow_1p08V_125C.lib \
  $sram_dir/RM_IHPSG13_2P_256x32_c2_bm_bist_slow_1p08V_125C.lib] {
  read_liberty \$lib
}
read_verilog $netlist
link_design $design
read_sdc $root/syn/constraint.sdc
# Time data pins only, because the reset tree is not buffered before placement
set_false_path -to [get_pins -hierarchical */RESET_B]
puts "worst setup slack at the slow corner:"
report_worst_slack -max -digits 3
report_tns -digits 3
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} -digits 3
TCL

echo "synth: timing at the slow corner"
if ! sta -no_init -exit "$work/sta.tcl" >"$work/timing.rpt" 2>&1; then
  tail -n 40 "$work/timing.rpt"
  echo "synth: STA FAILED"
  exit 1
fi
grep -A2 "worst setup slack" "$work/timing.rpt"
grep -E "^tns" "$work/timing.rpt" || true
grep -E "Chip area|Number of cells" "$work/reports/ihp-sg13g2/$design/base/synth_stat.txt" 2>/dev/null | head -n 4
echo "synth: report in $work/timing.rpt"
