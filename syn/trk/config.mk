# =============================================================================
# config.mk : OpenROAD flow configuration for ga_trk on IHP SG13G2
# =============================================================================

export DESIGN_NAME        = ga_trk
export DESIGN_NICKNAME    = ga_trk
export PLATFORM           = ihp-sg13g2

GA_ROOT                  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
GA_SRAM                  := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
GA_MACROS                 = RM_IHPSG13_1P_256x64_c2_bm_bist

# Sources
export VERILOG_FILES      = $(shell sed -n 's|^rtl/|$(GA_ROOT)/rtl/|p' $(GA_ROOT)/rtl/ga_trk.f)
export VERILOG_INCLUDE_DIRS = $(GA_ROOT)/rtl/include
export VERILOG_DEFINES    = -DGA_SRAM_MACRO
export SDC_FILE           = $(GA_ROOT)/syn/trk/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_SCRIPT       = $(GA_ROOT)/syn/trk/synth_gate.tcl

# Area first, as for the acquisition engine
export SYNTH_OPERATIONS_ARGS = -booth
export ABC_AREA           = 1
export SYNTH_MEMORY_MAX_BITS = 16384

# Macros
export ADDITIONAL_LEFS    = $(foreach m,$(GA_MACROS),$(GA_SRAM)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(GA_MACROS),$(GA_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(GA_MACROS),$(GA_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(GA_MACROS),$(GA_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS     = $(foreach m,$(GA_MACROS),$(GA_SRAM)/gds/$(m).gds)
export CORNERS            = slow fast

# Floorplan
# Three macros along the upper core edge and two along the lower one, with
# the logic between them, as for the acquisition engine. The 20 um margin
# holds the power ring. The core is as wide as the upper row needs.
export DIE_AREA           = 0 0 2480 800
export CORE_AREA          = 20 20 2460 780
export MACRO_PLACEMENT_TCL = $(GA_ROOT)/syn/macro_place.tcl
export GA_MACRO_ROWS      = $(GA_ROOT)/syn/trk/macro_rows.tcl
export MACRO_PLACE_HALO   = 20 20
export TAPCELL_TCL        = $(GA_ROOT)/syn/tapcell.tcl
export PDN_TCL            = $(GA_ROOT)/syn/pdn.tcl
export PLACE_PINS_ARGS    = -exclude top:* -exclude bottom:*

# Placement, clock tree and routing, with the hold repair of the SRAM inputs
# of the acquisition engine
export PLACE_DENSITY      = 0.60
export TNS_END_PERCENT    = 100
export PRE_DETAIL_PLACE_TCL = $(GA_ROOT)/syn/macro_inputs.tcl
export USE_FILL           = 1
export HOLD_SLACK_MARGIN  = 0.2
export SETUP_SLACK_MARGIN = 0.2
export POST_CTS_TCL       = $(GA_ROOT)/syn/cts_hold.tcl
export POST_FINAL_REPORT_TCL = $(GA_ROOT)/syn/pnr_report.tcl
