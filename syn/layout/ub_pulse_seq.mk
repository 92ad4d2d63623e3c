# PULSE SEQUENCER
# The 256 x 64 macro spans the top of the core with its pins facing down, and
# the sequencer and window logic take the rows below it.

# The macro views in config.mk are expanded from this name when the flow reads
# them, so setting it here is enough.
UB_SRAM := RM_IHPSG13_1P_256x64_c2_bm_bist

export DIE_AREA = 0 0 827.52 400.68
export CORE_AREA = 20.16 22.68 807.36 378.00
# The flow takes a size or a utilisation, never both, so the shared
# utilisation is cleared.
export CORE_UTILIZATION =

export MACRO_PLACEMENT_TCL = $(UB_ROOT)/syn/layout/sram_macros.tcl
export TAPCELL_TCL = $(UB_ROOT)/syn/layout/sram_rows.tcl
export PDN_TCL = $(UB_ROOT)/syn/layout/sram_pdn.tcl

# The halo keeps cells 10 um clear of the macro, so the router can reach its
# Metal2 pins through it.
export MACRO_PLACE_HALO = 10 10

# Wires cannot cross the macro below Metal5, so every port is put on the
# bottom edge under the cell rows.
export PLACE_PINS_ARGS = -exclude left:* -exclude right:* -exclude top:*
