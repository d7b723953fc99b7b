# =============================================================================
# trk_model.mk : tracking model self-checks and NumPy cross-check
# =============================================================================

TRK_MODEL_DIR    := dv/trk/model
TRK_MODEL_BUILD  := $(BUILD)/trk_model
TRK_MODEL_SRCS   := $(TRK_MODEL_DIR)/ga_trk_model.c $(TRK_MODEL_DIR)/ga_trk_siggen.c \
                    $(TRK_MODEL_DIR)/ga_trk_model_dpi.c
TRK_MODEL_HDR    := $(TRK_MODEL_DIR)/ga_trk_model.h sw/include/ga_trk_regs.h
TRK_MODEL_CC     ?= gcc
TRK_MODEL_SVDPI   = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
TRK_MODEL_CFLAGS  = -O2 -std=c99 -Wall -Wextra -I$(TRK_MODEL_DIR) -Isw/include -I$(TRK_MODEL_SVDPI)

# Testbenches list $(TRK_MODEL_SRCS) on the verilator command line, or build
# them into an archive, and add -I$(TRK_MODEL_DIR) for the .svh file.
TRK_MODEL_VFLAGS  = -I$(TRK_MODEL_DIR) -CFLAGS -I$(abspath $(TRK_MODEL_DIR)) -LDFLAGS -lm

TESTS            += trk_model trk_numpy trk_cordic_2lsb

.PHONY: test-trk_model test-trk_numpy test-trk_cordic_2lsb

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
$(TRK_MODEL_BUILD)/test_trk_model: $(TRK_MODEL_DIR)/test_trk_model.c $(TRK_MODEL_SRCS) \
                                   $(TRK_MODEL_HDR)
	mkdir -p $(TRK_MODEL_BUILD)
	$(TRK_MODEL_CC) $(TRK_MODEL_CFLAGS) -o $@ $(TRK_MODEL_DIR)/test_trk_model.c \
	  $(filter %.c,$(TRK_MODEL_SRCS)) -lm

# The DPI layer is compiled once more against the prototypes Verilator makes
# from the .svh file, so a signature that drifts fails the build.
$(TRK_MODEL_BUILD)/dpi_check.o: $(TRK_MODEL_DIR)/ga_trk_model_dpi.svh \
                                $(TRK_MODEL_DIR)/ga_trk_model_dpi.c $(TRK_MODEL_HDR)
	mkdir -p $(TRK_MODEL_BUILD)/dpi
	printf 'module trk_dpi_check;\n`include "ga_trk_model_dpi.svh"\nendmodule\n' \
	  > $(TRK_MODEL_BUILD)/dpi/trk_dpi_check.sv
	$(VERILATOR) --cc $(TRK_MODEL_BUILD)/dpi/trk_dpi_check.sv -I$(TRK_MODEL_DIR) \
	  --Mdir $(TRK_MODEL_BUILD)/dpi/obj -Wno-fatal > $(TRK_MODEL_BUILD)/dpi/verilator.txt 2>&1
	$(TRK_MODEL_CC) $(TRK_MODEL_CFLAGS) -Werror \
	  -include $(TRK_MODEL_BUILD)/dpi/obj/Vtrk_dpi_check__Dpi.h \
	  -c $(TRK_MODEL_DIR)/ga_trk_model_dpi.c -o $@

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test-trk_model: $(TRK_MODEL_BUILD)/test_trk_model $(TRK_MODEL_BUILD)/dpi_check.o
	$(TRK_MODEL_BUILD)/test_trk_model

test-trk_cordic_2lsb: $(TRK_MODEL_BUILD)/test_trk_model
	$(TRK_MODEL_BUILD)/test_trk_model --cordic-2lsb

test-trk_numpy: $(TRK_MODEL_BUILD)/test_trk_model
	$(TRK_MODEL_BUILD)/test_trk_model --numpy $(TRK_MODEL_BUILD)
	python3 $(TRK_MODEL_DIR)/check_trk_numpy.py $(TRK_MODEL_BUILD)
