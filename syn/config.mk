# LAYOUT SETTINGS
# One configuration serves every unit that is laid out on its own. The unit
# is chosen by DESIGN_NAME, and its netlist comes from synthesis through
# SYNTH_NETLIST_FILES.
export PLATFORM = ihp-sg13g2
export DESIGN_NAME ?= ub_channel
export DESIGN_NICKNAME = umbriel_$(DESIGN_NAME)

UB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
UB_KIT := $(PDK_ROOT)/ihp-sg13g2/libs.ref
UB_SRAM := RM_IHPSG13_1P_4096x16_c3_bm_bist

export VERILOG_FILES ?= $(shell sed -n 's|^\([a-z_]*\.sv\)$$|$(UB_ROOT)/rtl/\1|p' $(UB_ROOT)/rtl/ub_llrf_small.f)
export VERILOG_INCLUDE_DIRS = $(UB_ROOT)/rtl/include
export VERILOG_DEFINES = -D UB_SRAM_MACROS
export SDC_FILE = $(UB_ROOT)/syn/ub_llrf.sdc

# HOOKS
# Reset pins are left out of timing from the netlist to placement, and join
# it once placement has buffered the reset net. The last step writes the
# figures of sign-off for each corner.
export POST_SYNTH_TCL = $(UB_ROOT)/syn/layout/reset_untimed.tcl
export PRE_CTS_TCL = $(UB_ROOT)/syn/layout/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(UB_ROOT)/syn/layout/signoff.tcl

# CORNERS
# Sign-off times setup and hold at the slow (1.08 V, 125 C) and fast corners.
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# SRAM MACROS
export ADDITIONAL_LEFS = $(UB_KIT)/sg13g2_sram/lef/$(UB_SRAM).lef
export ADDITIONAL_SLOW_LIBS = $(UB_KIT)/sg13g2_sram/lib/$(UB_SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(UB_KIT)/sg13g2_sram/lib/$(UB_SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(UB_KIT)/sg13g2_sram/lib/$(UB_SRAM)_fast_1p32V_m55C.lib
export ADDITIONAL_GDS = $(UB_KIT)/sg13g2_sram/gds/$(UB_SRAM).gds

# FLOORPLAN
# The power ring needs a core of at least 100 um that sits 20 um inside the die.
export CORE_UTILIZATION ?= 40
export CORE_MARGIN = 20
export PLACE_DENSITY ?= 0.60

# FILL
# Decap cells break rule M1.b, so only plain fill cells are placed.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1

# UNIT SETTINGS
-include $(UB_ROOT)/syn/layout/$(DESIGN_NAME).mk
