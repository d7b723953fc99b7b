# =============================================================================
# config.mk : OpenROAD flow configuration for ga_acq on IHP SG13G2
# =============================================================================

export DESIGN_NAME        = ga_acq
export DESIGN_NICKNAME    = ga_acq
export PLATFORM           = ihp-sg13g2

GA_ROOT                  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
GA_SRAM                  := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
GA_MACROS                 = RM_IHPSG13_1P_4096x16_c3_bm_bist \
                            RM_IHPSG13_1P_512x64_c2_bm_bist \
                            RM_IHPSG13_1P_1024x32_c2_bm_bist \
                            RM_IHPSG13_1P_1024x16_c2_bm_bist \
                            RM_IHPSG13_1P_512x8_c3_bm_bist \
                            RM_IHPSG13_1P_64x64_c2_bm_bist

# Sources
export VERILOG_FILES      = $(shell sed -n 's|^rtl/|$(GA_ROOT)/rtl/|p' $(GA_ROOT)/rtl/ga_acq.f)
export VERILOG_INCLUDE_DIRS = $(GA_ROOT)/rtl/include
export VERILOG_DEFINES    = -DGA_SRAM_MACRO
export SDC_FILE           = $(GA_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1

# Area first: Booth multipliers and the default adders in place of the
# flow's Kogge-Stone map, and area-oriented ABC mapping. The slow corner
# has several nanoseconds of slack, so the faster adders buy nothing.
export SYNTH_OPERATIONS_ARGS = -booth
export ABC_AREA           = 1

# The twiddle, wipe-off and mixer tables are case statements that Yosys
# infers as ROMs before mapping them to logic. The largest, 512 x 29 bits,
# is over the flow's default memory limit, and every RAM is a macro.
export SYNTH_MEMORY_MAX_BITS = 16384

# Macros
export ADDITIONAL_LEFS    = $(foreach m,$(GA_MACROS),$(GA_SRAM)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(GA_MACROS),$(GA_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(GA_MACROS),$(GA_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(GA_MACROS),$(GA_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS     = $(foreach m,$(GA_MACROS),$(GA_SRAM)/gds/$(m).gds)
export CORNERS            = slow fast

# Floorplan
# Two macro rows along the upper and lower core edges with the logic between
# them. The 20 um margin holds the power ring.
export DIE_AREA           = 0 0 2390.4 950
export CORE_AREA          = 20 20 2370.4 930
export MACRO_PLACEMENT_TCL = $(GA_ROOT)/syn/macro_place.tcl
export GA_MACRO_ROWS     = $(GA_ROOT)/syn/macro_rows.tcl
export MACRO_PLACE_HALO   = 20 20
export TAPCELL_TCL        = $(GA_ROOT)/syn/tapcell.tcl
export PDN_TCL            = $(GA_ROOT)/syn/pdn.tcl

# The macros cover most of the upper and lower edges, so the pins go on the
# left and right edges.
export PLACE_PINS_ARGS    = -exclude top:* -exclude bottom:*

# Placement, clock tree and routing
export PLACE_DENSITY      = 0.60
export TNS_END_PERCENT    = 100
export PRE_DETAIL_PLACE_TCL = $(GA_ROOT)/syn/macro_inputs.tcl
export USE_FILL           = 1

# The SRAM inputs get a further hold repair after clock tree synthesis.
# The setup margin also limits the delay that hold buffers may add to the
# APB read path.
export HOLD_SLACK_MARGIN  = 0.2
export SETUP_SLACK_MARGIN = 0.2
export POST_CTS_TCL       = $(GA_ROOT)/syn/cts_hold.tcl

# Final figures per corner for syn/check_pnr
export POST_FINAL_REPORT_TCL = $(GA_ROOT)/syn/pnr_report.tcl
