# =============================================================================
# loss.mk : implementation loss run and signal invariant tests
# =============================================================================

LOSS_DIR      := $(BUILD)/loss
LOSS_CAPTURES ?= 2560
LOSS_PROCS    ?= 8
LOSS_SEED     ?= 3101

TESTS         += top_loss_ci top_noiseless top_codes

.PHONY: accept-loss test-top_loss_ci test-top_noiseless test-top_codes \
        build-top_loss_ci build-top_noiseless build-top_codes

# -----------------------------------------------------------------------------
# Loss run
# -----------------------------------------------------------------------------
# Captures 0 to LOSS_CAPTURES-1 are split over LOSS_PROCS processes of the
# shared testbench. A process that fails leaves a log without TB PASS, which
# the report refuses.
accept-loss: tb-build
	@rm -rf $(LOSS_DIR) && mkdir -p $(LOSS_DIR)
	@set -o pipefail; pids=""; status=0; \
	for part in $$(seq 0 $$(( $(LOSS_PROCS) - 1 ))); do \
	  first=$$(( part * $(LOSS_CAPTURES) / $(LOSS_PROCS) )); \
	  last=$$(( (part + 1) * $(LOSS_CAPTURES) / $(LOSS_PROCS) - 1 )); \
	  $(TB_BIN) +verilator+rand+reset+2 +verilator+seed+1 +test=top_loss +seed=$(LOSS_SEED) \
	    +loss_first=$$first +loss_last=$$last > $(LOSS_DIR)/part$$part.txt 2>&1 & \
	  pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	[ $$status -eq 0 ] || echo "accept-loss: a simulation process failed, see $(LOSS_DIR)"; \
	python3 dv/accept/loss_report --captures $(LOSS_CAPTURES) $(LOSS_DIR)/part*.txt \
	  | tee $(LOSS_DIR)/report.txt && [ $$status -eq 0 ]

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test-top_loss_ci: tb-build
	$(call tb_run,top_loss_ci,1301,1)

test-top_noiseless: tb-build
	$(call tb_run,top_noiseless,1302,1)

test-top_codes: tb-build
	$(call tb_run,top_codes,1303,1)

build-top_loss_ci build-top_noiseless build-top_codes: tb-build
	@true
