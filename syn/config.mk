# OpenROAD flow configuration for IHP SG13G2

export DESIGN_NAME ?= bul_baseband
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

BUL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist

BUL_FILELIST ?= $(BUL_ROOT)/rtl/bul_syn.f
export VERILOG_FILES = $(addprefix $(BUL_ROOT)/,$(shell grep -v -e '^\s*//' -e '^+' $(BUL_FILELIST)))
export VERILOG_INCLUDE_DIRS = $(BUL_ROOT)/rtl/common
export VERILOG_DEFINES = -DBUL_SYNTH
export SDC_FILE = $(BUL_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The flow flattens the design, but bul_baseband marks every unit instance
# keep_hierarchy, so the whole design is synthesized hierarchically at the unit
# boundaries. Registers that a unit duplicates for fanout then survive as in
# the unit's own synthesis instead of merging across units.
export SYNTH_HIERARCHICAL ?= 0
# Constant tables such as the FFT twiddle ROM are inferred as memories and
# map to logic, so the guard sits above the largest table.
export SYNTH_MEMORY_MAX_BITS = 16384

export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export CORNERS = slow fast

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export HOLD_SLACK_MARGIN = 0.2

# Layout (make pnr), one unit at a time
export PDN_TCL = $(BUL_ROOT)/syn/pdn.tcl
export POST_FINAL_REPORT_TCL = $(BUL_ROOT)/syn/corner_report.tcl
export MACRO_PLACE_HALO = 40 40
export TNS_END_PERCENT = 100
# Let hold repair after clock-tree synthesis and after global routing insert
# more buffers than the resizer's default limit
export PRE_CTS_TCL = $(BUL_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BUL_ROOT)/syn/hold_repair.tcl

# Floorplan the capture buffer by hand. Its 16 RAMs face two channels and a
# central block of logic, and the ports sit at the sides of that block.
ifeq ($(DESIGN_NAME),bul_capture_buffer)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 3700 2230
  export CORE_AREA = 20 20 3680 2210
  export MACRO_PLACEMENT_TCL = $(BUL_ROOT)/syn/capture_buffer_macros.tcl
  export IO_CONSTRAINTS = $(BUL_ROOT)/syn/capture_buffer_pins.tcl
endif

# Place the two bank RAMs of the NCA by hand with their pin edges facing the
# logic, and keep the ports off the bottom edge that the RAMs line. The core
# is filled more than the default to keep the logic near the RAM pins.
ifeq ($(DESIGN_NAME),bul_nca)
  export CORE_UTILIZATION = 50
  export MACRO_PLACEMENT_TCL = $(BUL_ROOT)/syn/nca_macros.tcl
  export PLACE_PINS_ARGS = -exclude bottom:*
endif
