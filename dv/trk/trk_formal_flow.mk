# =============================================================================
# trk_formal_flow.mk : report flow and update rule proofs of ga_trk
# =============================================================================

TRK_FLOW_DIR     := $(abspath $(BUILD))/formal_trk_flow
TRK_FLOW_JOBS    ?= 8
TRK_FLOW_REPORT  := prove_c4f4 prove_c4f64 cover_short_c4f4 cover_long_c4f4
TRK_FLOW_UPDATE  := prove_c4 cover_c4
TRK_FLOW_RUNS    := $(addprefix report_flow_,$(TRK_FLOW_REPORT)) \
                    $(addprefix update_rule_,$(TRK_FLOW_UPDATE))

# The property files also bind into the tracking bank testbench.
TRK_FLOW_SVA     := dv/trk/formal/report_flow_prop.sv dv/trk/formal/report_flow_bind.sv \
                    dv/trk/formal/update_rule_prop.sv dv/trk/formal/update_rule_bind.sv

# -----------------------------------------------------------------------------
# Proofs and covers
# -----------------------------------------------------------------------------
# The two runs go side by side. A failed, undecided or timed-out task leaves
# no PASS file, and a task counts only with its PASS file. The long report
# cover takes about 8 minutes on a loaded machine, so its limits are wide.
.PHONY: formal-trk-flow
formal: formal-trk-flow

formal-trk-flow:
	rm -rf $(TRK_FLOW_DIR)
	mkdir -p $(TRK_FLOW_DIR)
	cd dv/trk/formal && \
	  { timeout 1900 sby -f -j $(TRK_FLOW_JOBS) --prefix $(TRK_FLOW_DIR)/report_flow \
	      report_flow.sby $(TRK_FLOW_REPORT) > $(TRK_FLOW_DIR)/report_flow.txt 2>&1 & \
	    timeout 1900 sby -f -j $(TRK_FLOW_JOBS) --prefix $(TRK_FLOW_DIR)/update_rule \
	      update_rule.sby $(TRK_FLOW_UPDATE) > $(TRK_FLOW_DIR)/update_rule.txt 2>&1 & \
	    wait; }
	@grep -h "DONE" $(TRK_FLOW_DIR)/report_flow.txt $(TRK_FLOW_DIR)/update_rule.txt
	@for t in $(TRK_FLOW_RUNS); do \
	  test -f $(TRK_FLOW_DIR)/$$t/PASS || { echo "FAIL formal $$t"; exit 1; }; \
	  sed -n "s/.*Reached cover statement in step \([0-9]*\) at [a-z_]*: \(.*\)/$$t \2 \1/p" \
	    $(TRK_FLOW_DIR)/$$t/logfile.txt; \
	done | tee $(TRK_FLOW_DIR)/covers.txt; test $${PIPESTATUS[0]} -eq 0
	@echo "PASS formal-trk-flow (k-induction at depths 8 and 10, covers to step 210)"
