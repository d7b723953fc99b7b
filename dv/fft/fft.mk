# =============================================================================
# fft.mk : ga_fft testbench build and tests
# =============================================================================

FFT_TESTS                := fft_corr fft_code fft_inverse fft_cycles fft_abort fft_p10_shift \
                            fft_code_clip
FFT_DIR                  := $(BUILD)/fft_tb
FFT_BIN                  := $(FFT_DIR)/Vtb_ga_fft

FFT_SEED_fft_corr        := 1101
FFT_SEED_fft_code        := 1102
FFT_SEED_fft_inverse     := 1103
FFT_SEED_fft_cycles      := 1104
FFT_SEED_fft_abort       := 1105
FFT_SEED_fft_p10_shift   := 1106
FFT_SEED_fft_code_clip   := 1107

# Tests whose cover points sit inside the engine, run again by make coverage
FFT_COV_TESTS            := fft_p10_shift fft_code_clip

TESTS                    += $(FFT_TESTS) model_code_clip

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
FFT_RTL                  := rtl/lib/ga_sram_1p.v $(wildcard rtl/fft/*.v)
FFT_SVA                  := $(wildcard dv/sva/ga_fft_sva.sv)
FFT_TB                   := dv/fft/fft_bank_mon.sv dv/fft/tb_ga_fft.sv

# The model list comes from build/model/READY when it exists. Files that
# hold a main() are test programs of the model and are left out.
FFT_MODEL_LIST           := $(if $(wildcard build/model/READY),\
                              $(foreach f,$(filter %.c,$(shell cat build/model/READY)),\
                                $(wildcard dv/model/$(notdir $(f)))),\
                              $(wildcard dv/model/*.c))
FFT_MODEL_MAIN           := $(if $(FFT_MODEL_LIST),$(shell grep -lE '^int[[:space:]]+main' $(FFT_MODEL_LIST)))
FFT_MODEL_C              := $(filter-out $(FFT_MODEL_MAIN),$(FFT_MODEL_LIST))
FFT_MODEL_O              := $(patsubst dv/model/%.c,$(FFT_DIR)/model/%.o,$(FFT_MODEL_C))
FFT_DPI_INC              = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# The model is compiled as C99 by gcc and linked as an archive, so that its
# sources never go through the C++ compiler of the Verilator build.
$(FFT_DIR)/model/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	@mkdir -p $(dir $@)
	gcc -O2 -Idv/model -I$(FFT_DPI_INC) -c $< -o $@

$(FFT_DIR)/libga_model.a: $(FFT_MODEL_O)
	@test -n "$(FFT_MODEL_O)" || { echo "fft.mk: no model C sources in dv/model"; exit 1; }
	rm -f $@
	ar rcs $@ $^

# The binary is removed first, because the C++ make of Verilator does not
# relink when only the model archive has changed.
$(FFT_BIN): $(FFT_TB) $(FFT_SVA) $(FFT_RTL) rtl/include/ga_defs.vh dv/model/ga_model_dpi.svh \
            dv/fft/fft.mk $(FFT_DIR)/libga_model.a
	rm -f $@
	$(VERILATOR) --binary --timing --assert -j 0 \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  --x-initial unique --x-assign unique \
	  -Irtl/include -Idv/model --top-module tb_ga_fft --Mdir $(FFT_DIR) -o Vtb_ga_fft \
	  -CFLAGS -O2 -LDFLAGS "$(abspath $(FFT_DIR)/libga_model.a) -lm" \
	  $(FFT_RTL) $(FFT_SVA) $(FFT_TB)
	touch $@

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
define FFT_TEST_RULE
.PHONY: build-$(1) test-$(1)
build-$(1): $(FFT_BIN)
test-$(1): $(FFT_BIN)
	@$(FFT_BIN) +test=$(1) +seed=$(FFT_SEED_$(1)) \
	  +verilator+rand+reset+2 +verilator+seed+$(FFT_SEED_$(1)) > $(FFT_DIR)/$(1).log 2>&1; \
	rc=$$$$?; cat $(FFT_DIR)/$(1).log; \
	if [ $$$$rc -eq 0 ] && grep -qx 'PASS $(1)' $(FFT_DIR)/$(1).log; then \
	  echo "PASS $(1)"; else echo "FAIL $(1)"; exit 1; fi
endef

$(foreach t,$(FFT_TESTS),$(eval $(call FFT_TEST_RULE,$(t))))

# -----------------------------------------------------------------------------
# Code spectrum clip over every G2 state
# -----------------------------------------------------------------------------
.PHONY: test-model_code_clip
$(FFT_DIR)/test_code_clip: dv/model/test_code_clip.c dv/model/ga_model.c dv/model/ga_model.h
	@mkdir -p $(dir $@)
	gcc -O2 -std=c99 -Wall -Wextra -Idv/model -o $@ dv/model/test_code_clip.c dv/model/ga_model.c -lm

test-model_code_clip: $(FFT_DIR)/test_code_clip
	$(FFT_DIR)/test_code_clip

# -----------------------------------------------------------------------------
# Cover point build, run by make coverage
# -----------------------------------------------------------------------------
# Only the cover points are counted here. Line and branch figures stay those
# of the top-level tests.
FFT_COV_DIR              := $(BUILD)/coverage/fft_tb
FFT_COV_BIN              := $(FFT_COV_DIR)/Vtb_ga_fft

$(FFT_COV_BIN): $(FFT_TB) $(FFT_SVA) $(FFT_RTL) rtl/include/ga_defs.vh dv/model/ga_model_dpi.svh \
                dv/fft/fft.mk dv/coverage/cover_points.sv $(FFT_DIR)/libga_model.a
	@mkdir -p $(FFT_COV_DIR)
	rm -f $@
	$(VERILATOR) --binary --timing --assert --coverage-user -j 0 \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  --x-initial unique --x-assign unique \
	  -Irtl/include -Idv/model --top-module tb_ga_fft --Mdir $(FFT_COV_DIR) -o Vtb_ga_fft \
	  -CFLAGS -O2 -LDFLAGS "$(abspath $(FFT_DIR)/libga_model.a) -lm" \
	  $(FFT_RTL) $(FFT_SVA) $(FFT_TB) dv/coverage/cover_points.sv > $(FFT_COV_DIR)/build.txt 2>&1 \
	  || { tail -n 40 $(FFT_COV_DIR)/build.txt; exit 1; }
	touch $@

# $(COV_DAT_DIR) is given by make coverage
define FFT_COV_RULE
.PHONY: cov-$(1)
cov-$(1): $(FFT_COV_BIN)
	@test -n "$(COV_DAT_DIR)" || { echo "cov-$(1): COV_DAT_DIR is not set"; exit 1; }
	@$(FFT_COV_BIN) +test=$(1) +seed=$(FFT_SEED_$(1)) \
	  +verilator+rand+reset+2 +verilator+seed+$(FFT_SEED_$(1)) \
	  +verilator+coverage+file+$(COV_DAT_DIR)/$(1).dat > $(FFT_COV_DIR)/$(1).log 2>&1; \
	rc=$$$$?; cat $(FFT_COV_DIR)/$(1).log; \
	if [ $$$$rc -eq 0 ] && grep -qx 'PASS $(1)' $(FFT_COV_DIR)/$(1).log; then \
	  echo "PASS $(1)"; else echo "FAIL $(1)"; exit 1; fi
endef

$(foreach t,$(FFT_COV_TESTS),$(eval $(call FFT_COV_RULE,$(t))))
