# =============================================================================
# formal.mk : SymbiYosys proof of FFT bank exclusivity
# =============================================================================

FORMAL_DIR   := $(abspath $(BUILD))/formal_proof
FORMAL_TASKS := prove_n8 prove_n16 prove_n32 prove_n2048 \
                corr_n8 corr_n16 corr_n32 \
                code_n8 code_n16 code_n32 \
                stream_n8 stream_n16 stream_n32

# -----------------------------------------------------------------------------
# Proof and covers
# -----------------------------------------------------------------------------
# sby exits non-zero on a failed, undecided or timed-out task. A task counts
# only with its PASS file, so one that never ran fails the target as well.
.PHONY: formal
formal:
	rm -rf $(FORMAL_DIR)/fft_bank $(FORMAL_DIR)/fft_bank_* $(FORMAL_DIR)/covers.txt
	mkdir -p $(FORMAL_DIR)
	cd dv/formal && timeout 600 sby -f -j 8 --prefix $(FORMAL_DIR)/fft_bank fft_bank.sby \
	  $(FORMAL_TASKS)
	@for t in $(FORMAL_TASKS); do \
	  test -f $(FORMAL_DIR)/fft_bank_$$t/PASS || { echo "FAIL formal $$t"; exit 1; }; \
	  sed -n "s/.*Reached cover statement in step \([0-9]*\) at ga_fft_formal: \(.*\)/$$t \2 \1/p" \
	    $(FORMAL_DIR)/fft_bank_$$t/logfile.txt; \
	done | tee $(FORMAL_DIR)/covers.txt; test $${PIPESTATUS[0]} -eq 0
	@echo "PASS formal"
