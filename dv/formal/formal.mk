# =============================================================================
# formal.mk : SymbiYosys proofs of FFT bank exclusivity and job order
# =============================================================================

FORMAL_DIR   := $(abspath $(BUILD))/formal_proof
FORMAL_JOBS  ?= 8
FFT_TASKS    := prove_n8 prove_n16 prove_n32 prove_n2048 \
                corr_n8 corr_n16 corr_n32 \
                code_n8 code_n16 code_n32 \
                stream_n8 stream_n16 stream_n32
ORDER_TASKS  := prove_q2r4 prove_q4r8 prove_q8r16 cover_q2r4
FORMAL_RUNS  := $(addprefix fft_bank_,$(FFT_TASKS)) $(addprefix job_order_,$(ORDER_TASKS))

# -----------------------------------------------------------------------------
# Proofs and covers
# -----------------------------------------------------------------------------
# sby exits non-zero on a failed, undecided or timed-out task. A task counts
# only with its PASS file, so one that never ran fails the target as well.
.PHONY: formal
formal:
	rm -rf $(FORMAL_DIR)
	mkdir -p $(FORMAL_DIR)
	cd dv/formal && timeout 600 sby -f -j $(FORMAL_JOBS) --prefix $(FORMAL_DIR)/fft_bank \
	  fft_bank.sby $(FFT_TASKS)
	cd dv/formal && timeout 600 sby -f -j $(FORMAL_JOBS) --prefix $(FORMAL_DIR)/job_order \
	  job_order.sby $(ORDER_TASKS)
	@for t in $(FORMAL_RUNS); do \
	  test -f $(FORMAL_DIR)/$$t/PASS || { echo "FAIL formal $$t"; exit 1; }; \
	  sed -n "s/.*Reached cover statement in step \([0-9]*\) at ga_[a-z_]*: \(.*\)/$$t \2 \1/p" \
	    $(FORMAL_DIR)/$$t/logfile.txt; \
	done | tee $(FORMAL_DIR)/covers.txt; test $${PIPESTATUS[0]} -eq 0
	@echo "PASS formal"
