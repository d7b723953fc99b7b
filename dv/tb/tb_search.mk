# =============================================================================
# tb_search.mk : search, budget and corner-case tests
# =============================================================================

TB4_DIR     := $(BUILD)/tb4
TB4_BIN     := $(TB4_DIR)/obj/Vtb_ga_acq4
TB4_SRCS    := dv/tb/tb_apb_sva.sv dv/tb/tb_port_sva.sv dv/tb/tb_ga_acq4.sv
TB4_HDRS    := dv/tb/tb_top_common.svh dv/tb/tb_env.svh dv/tb/tb_tests.svh dv/tb/tb_tests_search.svh \
               dv/model/ga_model_dpi.svh dv/model/ga_model_dpi_ext.svh rtl/include/ga_defs.vh

TB4_VFLAGS  := --binary --timing --assert -j 0 --top-module tb_ga_acq4 \
               --timescale 1ns/1ps -Irtl/include -Idv/model -Idv/tb \
               --x-initial unique --x-assign unique \
               -Wno-fatal -Wno-lint -Wno-style \
               -CFLAGS -O2 -LDFLAGS -lm \
               --Mdir $(TB4_DIR)/obj

# The search tests include the added model imports, which tb.mk does not list.
$(TB_BIN): dv/model/ga_model_dpi_ext.svh

# -----------------------------------------------------------------------------
# Four-instance build
# -----------------------------------------------------------------------------
$(TB4_BIN): $(TB4_SRCS) $(TB4_HDRS) $(TB_RTL) $(TB_SVA) $(TB_MODEL_A) $(RTL_F) dv/tb/tb_search.mk
	@mkdir -p $(TB4_DIR)
	$(VERILATOR) $(TB4_VFLAGS) -f $(RTL_F) $(TB_SVA) $(TB4_SRCS) $(abspath $(TB_MODEL_A)) \
	  > $(TB4_DIR)/build.txt 2>&1 || { tail -n 40 $(TB4_DIR)/build.txt; exit 1; }

.PHONY: tb4-build
tb4-build: $(TB4_BIN)

# $(call tb4_run,test,seed,simulator seed), as tb_run on the four-instance top
define tb4_run
	@set -o pipefail; \
	if $(TB4_BIN) +verilator+rand+reset+2 +verilator+seed+$(3) +test=$(1) +seed=$(2) \
	     2>&1 | tee $(TB4_DIR)/$(1).txt && grep -q '^TB PASS' $(TB4_DIR)/$(1).txt; \
	then echo "PASS $(1) seed $(2)"; else echo "FAIL $(1) seed $(2)"; exit 1; fi
endef

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# top_sweep4 runs four instances for about eight million cycles and is kept
# out of the default run; top_sweep4_ci measures the same budget on one.
TESTS       += top_sweep4_ci top_four_same top_corner_signal top_corner_levels top_bins_1ms \
               top_bins_8ms top_acc_words top_peak_ties top_thresh_edge
TESTS_LONG  += top_sweep4

.PHONY: test-top_sweep4_ci test-top_sweep4 test-top_four_same test-top_corner_signal \
        test-top_corner_levels test-top_bins_1ms test-top_bins_8ms test-top_acc_words \
        test-top_peak_ties test-top_thresh_edge

test-top_sweep4_ci: $(TB_BIN)
	$(call tb_run,top_sweep4_ci,911,1)

test-top_sweep4: $(TB4_BIN)
	$(call tb4_run,top_sweep4,912,1)

test-top_four_same: $(TB4_BIN)
	$(call tb4_run,top_four_same,913,1)

test-top_corner_signal: $(TB_BIN)
	$(call tb_run,top_corner_signal,914,1)

test-top_corner_levels: $(TB_BIN)
	$(call tb_run,top_corner_levels,915,1)

test-top_bins_1ms: $(TB_BIN)
	$(call tb_run,top_bins_1ms,916,1)

test-top_bins_8ms: $(TB_BIN)
	$(call tb_run,top_bins_8ms,917,1)

test-top_acc_words: $(TB_BIN)
	$(call tb_run,top_acc_words,918,1)

test-top_peak_ties: $(TB_BIN)
	$(call tb_run,top_peak_ties,919,1)

test-top_thresh_edge: $(TB_BIN)
	$(call tb_run,top_thresh_edge,920,1)

# Build steps, used by the mutant runner
build-top_sweep4 build-top_four_same: $(TB4_BIN)
	@true

build-top_sweep4_ci build-top_corner_signal build-top_corner_levels build-top_bins_1ms \
build-top_bins_8ms build-top_acc_words build-top_peak_ties build-top_thresh_edge: $(TB_BIN)
	@true
