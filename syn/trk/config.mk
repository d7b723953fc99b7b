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
