# =============================================================================
# trk_formal_buf.mk : tracking bank buffer halves and RAM port proofs
# =============================================================================

TRK_BUF_FORMAL_DIR   := $(abspath $(BUILD))/formal_trk_buf
TRK_BUF_FORMAL_JOBS  ?= 8
TRK_BUF_PROVE_TASKS  := prove_c4w1 prove_c4w4 prove_c48w128
TRK_BUF_COVER_TASKS  := cover_fast_c4w1 cover_early_c4w1 cover_paced_c4w1
TRK_BUF_FORMAL_TASKS := $(TRK_BUF_PROVE_TASKS) $(TRK_BUF_COVER_TASKS)

# -----------------------------------------------------------------------------
# Proofs and covers
# -----------------------------------------------------------------------------
# sby exits non-zero on a failed, undecided or timed-out task. A task counts
# only with its PASS file, so one that never ran fails the target as well.
.PHONY: formal-trk-buf
formal: formal-trk-buf

formal-trk-buf:
	rm -rf $(TRK_BUF_FORMAL_DIR)
	mkdir -p $(TRK_BUF_FORMAL_DIR)
	cd dv/trk/formal && timeout 600 sby -f -j $(TRK_BUF_FORMAL_JOBS) \
	  --prefix $(TRK_BUF_FORMAL_DIR)/trk_buf trk_buf.sby $(TRK_BUF_FORMAL_TASKS)
	@for t in $(TRK_BUF_FORMAL_TASKS); do \
	  test -f $(TRK_BUF_FORMAL_DIR)/trk_buf_$$t/PASS || { echo "FAIL formal-trk-buf $$t"; exit 1; }; \
	done
	@for t in $(TRK_BUF_PROVE_TASKS); do \
	  grep -q "Status returned by engine for induction: pass" $(TRK_BUF_FORMAL_DIR)/trk_buf_$$t/logfile.txt \
	    || { echo "FAIL formal-trk-buf $$t: induction did not pass"; exit 1; }; \
	  echo "trk_buf_$$t proved by k-induction, depth 4"; \
	done
	@for t in $(TRK_BUF_COVER_TASKS); do \
	  sed -n "s/.*Reached cover statement in step \([0-9]*\) at ga_[a-z_]*: g_cover_[a-z]*\.\(.*\)/trk_buf_$$t \2 \1/p" \
	    $(TRK_BUF_FORMAL_DIR)/trk_buf_$$t/logfile.txt; \
	done | tee $(TRK_BUF_FORMAL_DIR)/covers.txt; test $${PIPESTATUS[0]} -eq 0
	@echo "PASS formal-trk-buf"
