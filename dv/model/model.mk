# =============================================================================
# model.mk : reference model builds, self-test and NumPy cross-check
# =============================================================================

MODEL_DIR     := dv/model
MODEL_BUILD   := $(BUILD)/model
MODEL_SRC     := $(MODEL_DIR)/ga_model.c $(MODEL_DIR)/ga_siggen.c $(MODEL_DIR)/ga_model_dpi.c
MODEL_HDR     := $(MODEL_DIR)/ga_model.h
MODEL_CC      ?= gcc
MODEL_SVDPI    = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
MODEL_CFLAGS   = -O2 -std=c99 -Wall -Wextra -I$(MODEL_DIR) -I$(MODEL_SVDPI)

# Testbenches list $(MODEL_SRC) on the verilator command line and add
# -CFLAGS -I$(abspath $(MODEL_DIR)) and -I$(MODEL_DIR) for the .svh files.
MODEL_VFLAGS   = -I$(MODEL_DIR) -CFLAGS -I$(abspath $(MODEL_DIR)) -LDFLAGS -lm

TESTS         += model_selftest model_numpy model_fft_bound


.PHONY: model-lib test-model_selftest test-model_numpy test-model_fft_bound

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
model-lib: $(MODEL_BUILD)/libga_model.so $(MODEL_BUILD)/libga_model.a

$(MODEL_BUILD)/test_model: $(MODEL_DIR)/test_model.c $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/test_model.c $(MODEL_SRC) -lm

$(MODEL_BUILD)/libga_model.so: $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -shared -fPIC -o $@ $(MODEL_SRC) -lm

$(MODEL_BUILD)/libga_model.a: $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)/obj
	for f in $(MODEL_SRC); do \
	  $(MODEL_CC) $(MODEL_CFLAGS) -c $$f -o $(MODEL_BUILD)/obj/$$(basename $${f%.c}).o || exit 1; \
	done
	ar rcs $@ $(MODEL_BUILD)/obj/ga_model.o $(MODEL_BUILD)/obj/ga_siggen.o $(MODEL_BUILD)/obj/ga_model_dpi.o

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test-model_selftest: $(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_model

test-model_fft_bound: $(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_model --bound

test-model_numpy: $(MODEL_BUILD)/libga_model.so
	python3 $(MODEL_DIR)/check_numpy.py $(MODEL_BUILD)/libga_model.so
