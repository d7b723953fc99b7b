# =============================================================================
# accept.mk : agreement run and replay-table sweep
# =============================================================================

ACCEPT_DIR     := $(BUILD)/accept
AGREE_FIRST    ?= 1
AGREE_TRIALS   ?= 200
AGREE_PROCS    ?= 8
AGREE_SEED     ?= 1401
SWEEP_FIRST    ?= 1
SWEEP_TRIALS   ?= 1000
SWEEP_BIN      := $(ACCEPT_DIR)/table_sweep
SWEEP_SRC      := dv/accept/table_sweep.c dv/model/ga_model.c dv/model/ga_siggen.c

TESTS          += top_agree_ci

.PHONY: accept-agree accept-sweep test-top_agree_ci build-top_agree_ci

# -----------------------------------------------------------------------------
# CI subset
# -----------------------------------------------------------------------------
# Eight trials, decided by the bit-exact comparison alone.
test-top_agree_ci: $(TB_BIN)
	$(call tb_run,top_agree_ci,1301,1)

build-top_agree_ci: $(TB_BIN)
	@true

# -----------------------------------------------------------------------------
# Agreement run
# -----------------------------------------------------------------------------
# The trials are split into AGREE_PROCS contiguous blocks, one simulation of
# the shared testbench each. The report fails on a missing trial line, a
# simulation without its PASS line or a double result that the model alone
# does not repeat, as well as below 99%.
accept-agree: $(TB_BIN) $(SWEEP_BIN)
	@mkdir -p $(ACCEPT_DIR)
	rm -f $(ACCEPT_DIR)/agree_*.txt
	$(SWEEP_BIN) -t $(AGREE_FIRST) $(AGREE_TRIALS) $(ACCEPT_DIR)/agree_model.txt
	@per=$$(( ($(AGREE_TRIALS) + $(AGREE_PROCS) - 1) / $(AGREE_PROCS) )); \
	start=$$(date +%s); \
	for p in $$(seq 0 $$(( $(AGREE_PROCS) - 1 ))); do \
	  first=$$(( $(AGREE_FIRST) + p * per )); \
	  left=$$(( $(AGREE_FIRST) + $(AGREE_TRIALS) - first )); \
	  count=$$(( left < per ? left : per )); \
	  [ $$count -gt 0 ] || continue; \
	  echo "agree: process $$p  trials $$first to $$(( first + count - 1 ))"; \
	  $(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$$(( p + 1 )) +test=top_agree \
	    +seed=$$(( $(AGREE_SEED) + p )) +agree_first=$$first +agree_count=$$count \
	    > $(ACCEPT_DIR)/agree_$$p.txt 2>&1 & \
	done; \
	wait; \
	echo "agree: $$(( $$(date +%s) - start )) s wall time"
	@set -o pipefail; python3 dv/accept/agree_report --first $(AGREE_FIRST) \
	  --trials $(AGREE_TRIALS) --model $(ACCEPT_DIR)/agree_model.txt \
	  $(ACCEPT_DIR)/agree_[0-9]*.txt | tee $(ACCEPT_DIR)/agree_report.txt

# -----------------------------------------------------------------------------
# Replay-table and code-spectrum sweep
# -----------------------------------------------------------------------------
$(SWEEP_BIN): $(SWEEP_SRC) dv/model/ga_model.h dv/accept/accept.mk
	@mkdir -p $(dir $@)
	$(TB_CC) -O2 -std=c99 -Wall -Wextra -Idv/model -o $@ $(SWEEP_SRC) -lm

accept-sweep: $(SWEEP_BIN)
	@set -o pipefail; start=$$(date +%s); \
	$(SWEEP_BIN) $(SWEEP_FIRST) $(SWEEP_TRIALS) $(ACCEPT_DIR)/sweep_trials.txt \
	  | tee $(ACCEPT_DIR)/sweep_report.txt; \
	echo "sweep: $$(( $$(date +%s) - start )) s wall time"
