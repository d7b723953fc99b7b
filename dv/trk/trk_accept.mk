# =============================================================================
# trk_accept.mk : performance runs of the tracking bank model
# =============================================================================

TRK_ACCEPT_DIR  := $(BUILD)/trk_accept
TRK_ACCEPT_BIN  := $(TRK_ACCEPT_DIR)/trk_perf
TRK_ACCEPT_SRC  := dv/trk/accept/trk_perf.c dv/trk/model/ga_trk_model.c \
                   dv/trk/model/ga_trk_siggen.c
TRK_ACCEPT_RUNS := accept-trk-pullin accept-trk-steady accept-trk-loss accept-trk-dyn \
                   accept-trk-lost

.PHONY: accept-trk accept-trk-pullin accept-trk-steady accept-trk-loss accept-trk-dyn \
        accept-trk-lost

# -----------------------------------------------------------------------------
# Harness
# -----------------------------------------------------------------------------
$(TRK_ACCEPT_BIN): $(TRK_ACCEPT_SRC) dv/trk/model/ga_trk_model.h dv/trk/trk_accept.mk
	@mkdir -p $(dir $@)
	gcc -O2 -std=c99 -Wall -Wextra -Idv/trk/model -o $@ $(TRK_ACCEPT_SRC) -lm

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# $(call trk_accept_run,run): the harness prints its figure and verdict and
# exits non-zero on a miss or an incomplete run. Its output is kept.
define trk_accept_run
	@set -o pipefail; $(TRK_ACCEPT_BIN) $(1) | tee $(TRK_ACCEPT_DIR)/$(1).txt
endef

accept-trk-pullin: $(TRK_ACCEPT_BIN)
	$(call trk_accept_run,pullin)

accept-trk-steady: $(TRK_ACCEPT_BIN)
	$(call trk_accept_run,steady)

accept-trk-loss: $(TRK_ACCEPT_BIN)
	$(call trk_accept_run,fxp)

accept-trk-dyn: $(TRK_ACCEPT_BIN)
	$(call trk_accept_run,dyn)

accept-trk-lost: $(TRK_ACCEPT_BIN)
	$(call trk_accept_run,lost)

# Every run, one after the other, so at most three processes run at once.
# A miss does not stop the later runs, and the target fails at the end.
accept-trk: $(TRK_ACCEPT_BIN)
	@status=0; \
	for run in $(TRK_ACCEPT_RUNS); do \
	  $(MAKE) --no-print-directory $$run || status=1; \
	done; \
	exit $$status
