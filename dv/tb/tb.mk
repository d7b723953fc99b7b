# =============================================================================
# tb.mk : top-level testbench build and tests
# =============================================================================

TB_DIR      := $(BUILD)/tb
TB_BIN      := $(TB_DIR)/obj/Vtb_ga_acq
TB_SRCS     := dv/tb/tb_apb_sva.sv dv/tb/tb_port_sva.sv dv/tb/tb_ga_acq.sv
TB_HDRS     := dv/tb/tb_top_common.svh dv/tb/tb_env.svh dv/tb/tb_tests.svh dv/tb/tb_tests_search.svh dv/tb/tb_tests_control.svh dv/tb/tb_tests_agree.svh dv/tb/tb_tests_loss.svh dv/model/ga_model_dpi.svh rtl/include/ga_defs.vh
TB_RTL      := $(filter %.v,$(shell cat $(RTL_F)))
TB_SVA      := $(wildcard dv/sva/*.sv)

# Model sources: the list in build/model/READY once the model builds, else
# every C file of dv/model except test mains. They are compiled as C with
# gcc and linked as one archive.
TB_READY    := $(BUILD)/model/READY
TB_MODEL_C  := $(if $(wildcard $(TB_READY)),\
                 $(filter dv/model/%.c,$(shell cat $(TB_READY))),\
                 $(filter-out dv/model/test_%.c,$(wildcard dv/model/*.c)))
TB_MODEL_A  := $(TB_DIR)/model/libga_model_tb.a
TB_CC       ?= gcc
TB_SVDPI     = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

TB_VFLAGS   := --binary --timing --assert -j 0 --top-module tb_ga_acq \
               --timescale 1ns/1ps -Irtl/include -Idv/model -Idv/tb \
               --x-initial unique --x-assign unique \
               -Wno-fatal -Wno-lint -Wno-style \
               -CFLAGS -O2 -LDFLAGS -lm \
               --Mdir $(TB_DIR)/obj

# -----------------------------------------------------------------------------
# Build, shared by every top-level test
# -----------------------------------------------------------------------------
$(TB_MODEL_A): $(TB_MODEL_C) dv/model/ga_model.h
	@mkdir -p $(dir $@)
	@test -n "$(TB_MODEL_C)" || { echo "tb: no model sources in dv/model"; exit 1; }
	rm -f $@
	for f in $(TB_MODEL_C); do \
	  $(TB_CC) -O2 -std=c99 -Idv/model -I$(TB_SVDPI) -c $$f \
	    -o $(dir $@)$$(basename $${f%.c}).o || exit 1; \
	done
	ar rcs $@ $(patsubst dv/model/%.c,$(dir $@)%.o,$(TB_MODEL_C))

$(TB_BIN): $(TB_SRCS) $(TB_HDRS) $(TB_RTL) $(TB_SVA) $(TB_MODEL_A) $(RTL_F) dv/tb/tb.mk
	@mkdir -p $(TB_DIR)
	$(VERILATOR) $(TB_VFLAGS) -f $(RTL_F) $(TB_SVA) $(TB_SRCS) $(abspath $(TB_MODEL_A)) \
	  > $(TB_DIR)/build.txt 2>&1 || { tail -n 40 $(TB_DIR)/build.txt; exit 1; }

.PHONY: tb-build
tb-build: $(TB_BIN)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# $(call tb_run,test,seed,simulator seed): the binary must exit cleanly and
# print its own PASS line, so a crash or an early $finish reads as a failure.
# The simulator seed sets the random power-up state of flops and RAMs.
define tb_run
	@set -o pipefail; \
	if $(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(3) +test=$(1) +seed=$(2) \
	     2>&1 | tee $(TB_DIR)/$(1).txt && grep -q '^TB PASS' $(TB_DIR)/$(1).txt; \
	then echo "PASS $(1) seed $(2)"; else echo "FAIL $(1) seed $(2)"; exit 1; fi
endef

TESTS += top_single_bin top_regs top_no_capture top_two_prn top_sample_rates top_meetings \
         top_reset_midjob top_full_grid top_capture_edges

.PHONY: test-top_single_bin test-top_regs test-top_no_capture test-top_two_prn \
        test-top_sample_rates test-top_meetings test-top_reset_midjob test-top_full_grid \
        test-top_capture_edges

test-top_single_bin: $(TB_BIN)
	$(call tb_run,top_single_bin,101,1)

test-top_regs: $(TB_BIN)
	$(call tb_run,top_regs,202,1)

test-top_no_capture: $(TB_BIN)
	$(call tb_run,top_no_capture,303,1)

test-top_two_prn: $(TB_BIN)
	$(call tb_run,top_two_prn,404,1)

test-top_sample_rates: $(TB_BIN)
	$(call tb_run,top_sample_rates,505,1)

test-top_meetings: $(TB_BIN)
	$(call tb_run,top_meetings,606,1)

test-top_reset_midjob: $(TB_BIN)
	$(call tb_run,top_reset_midjob,707,1)

test-top_full_grid: $(TB_BIN)
	$(call tb_run,top_full_grid,808,1)

test-top_capture_edges: $(TB_BIN)
	$(call tb_run,top_capture_edges,909,1)

# Build step alone, used by the mutant runner
build-top_%: $(TB_BIN)
	@true
