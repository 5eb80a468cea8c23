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
  $sram_dir/RM_IHPSG13_2P_256x32_c2_bm_bist_slow_1p08V_125C.lib \
  $sram_dir/RM_IHPSG13_1P_64x64_c2_bm_bist_slow_1p08V_125C.lib] {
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

# Buffer the netlist as physical synthesis would before placement, once with
# repair_design and once with its gain buffering for unplaced netlists, because
# each leaves paths that the other closes. Nothing is placed, so the nets carry
# no wire RC and the figures only show what the fanout of the unbuffered
# netlist costs.
platform="$FLOW_HOME/platforms/ihp-sg13g2"
buffer_pass() {
  local name="$1" command="$2"
  cat >"$work/$name.tcl" <<TCL
read_lef $platform/lef/sg13g2_tech.lef
read_lef $platform/lef/sg13g2_stdcell.lef
foreach lef [glob $PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_*.lef] {
  read_lef \$lef
}
read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob $sram_dir/RM_IHPSG13_*_1024x64_c2_bm_bist_slow_1p08V_125C.lib \
  $sram_dir/RM_IHPSG13_*_1024x32_c2_bm_bist_slow_1p08V_125C.lib \
  $sram_dir/RM_IHPSG13_2P_512x32_c2_bm_bist_slow_1p08V_125C.lib \
  $sram_dir/RM_IHPSG13_2P_256x32_c2_bm_bist_slow_1p08V_125C.lib \
  $sram_dir/RM_IHPSG13_1P_64x64_c2_bm_bist_slow_1p08V_125C.lib] {
  read_liberty \$lib
}
read_verilog $netlist
link_design $design
read_sdc $root/syn/constraint.sdc
set_false_path -to [get_pins -hierarchical */RESET_B]
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
puts "buffering: $command"
$command
report_design_area
puts "worst setup slack after buffering:"
report_worst_slack -max -digits 3
report_tns -digits 3
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} -digits 3
TCL

  echo "synth: buffering with $command, no wire RC"
  if ! openroad -no_init -exit "$work/$name.tcl" >"$work/$name.rpt" 2>&1; then
    tail -n 40 "$work/$name.rpt"
    echo "synth: BUFFERING FAILED ($command)"
    exit 1
  fi
  if ! grep -q "worst setup slack after buffering" "$work/$name.rpt"; then
    echo "synth: buffered report $work/$name.rpt incomplete"
    exit 1
  fi
}
buffer_pass buffered "repair_design"
buffer_pass buffered_gain "repair_design -pre_placement"

stat="$work/reports/ihp-sg13g2/$design/base/synth_stat.txt"
plain=$(grep -A1 "^worst setup slack at the slow corner" "$work/timing.rpt" | tail -n 1)
buffered=$(grep -A1 "^worst setup slack after buffering" "$work/buffered.rpt" | tail -n 1)
gain=$(grep -A1 "^worst setup slack after buffering" "$work/buffered_gain.rpt" | tail -n 1)
echo "synth: worst slack, synthesized netlist without buffering: $plain"
echo "synth: worst slack after repair_design, no wire RC: $buffered"
echo "synth: worst slack after repair_design -pre_placement, no wire RC: $gain"
grep -E "Inserted|Design area" "$work/buffered.rpt" "$work/buffered_gain.rpt" || true
# Report the whole hierarchy where units were kept as modules
summary="$work/synth_summary.txt"
if grep -q "=== design hierarchy ===" "$stat"; then
  sed -n '/=== design hierarchy ===/,$p' "$stat" >"$summary"
else
  cp "$stat" "$summary"
fi
if ! grep -E "Chip area for (top )?module|^ +[0-9]+ +[0-9.e+]+ cells$" "$summary" | head -n 2 | grep -q .; then
  echo "synth: cell statistics missing in $stat"
  exit 1
fi
grep -E "Chip area for (top )?module|^ +[0-9]+ +[0-9.e+]+ cells$" "$summary" | head -n 2
echo "synth: reports in $work/timing.rpt, $work/buffered.rpt and $work/buffered_gain.rpt"
