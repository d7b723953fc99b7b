# =============================================================================
# Makefile : lint, elaboration, tests and implementation runs
# =============================================================================

SHELL        := /bin/bash
BUILD        ?= build
TOP          ?= ga_acq
RTL_F        := rtl/ga_acq.f
VERILATOR    ?= verilator
export TMPDIR ?= /tmp

# -----------------------------------------------------------------------------
# Test registry, filled by the dv/*/*.mk fragments
# -----------------------------------------------------------------------------
TESTS        :=
TESTS_XFAIL  :=
TESTS_LONG   :=

.PHONY: all lint elab test
all: lint elab test

# The top-level testbench fragment comes first, because others name its
# binary in their prerequisites.
include dv/tb/tb.mk
include $(filter-out dv/tb/tb.mk,$(sort $(wildcard dv/*/*.mk)))

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f $(RTL_F) --top-module $(TOP)
	slang --quiet -f $(RTL_F) --top $(TOP)
	@for f in $(filter %.v,$(shell cat $(RTL_F))); do \
	  verible-verilog-format --flagfile=rtl/verible_format.flags --verify $$f || exit 1; \
	done
	@echo "PASS format"

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	dv/run_tests $(TESTS) --xfail "$(TESTS_XFAIL)"

# Long runs outside the per-landing checks
.PHONY: test-long
test-long:
	dv/run_tests $(TESTS_LONG)

# -----------------------------------------------------------------------------
# Synthesis and slow-corner timing (outside CI)
# -----------------------------------------------------------------------------
SYN_DIR      := $(BUILD)/syn
SYN_RESULTS   = $(SYN_DIR)/results/ihp-sg13g2/ga_acq/base

.PHONY: synth
synth:
	rm -rf $(SYN_DIR) && mkdir -p $(SYN_DIR)
	$(MAKE) -C $(SYN_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$$(nproc) synth
	GA_NETLIST=$(SYN_RESULTS)/1_2_yosys.v GA_SDC=$(CURDIR)/syn/constraint.sdc \
	  sta -no_init -exit syn/sta_synth.tcl | tee $(SYN_DIR)/timing.txt
	syn/report_cells $(SYN_DIR)/reports/ihp-sg13g2/ga_acq/base/synth_stat.txt

# -----------------------------------------------------------------------------
# Layout and sign-off timing at the slow and fast corners (outside CI)
# -----------------------------------------------------------------------------
PNR_DIR      := $(BUILD)/pnr
PNR_CORES    ?= $(shell nproc)

.PHONY: pnr
pnr:
	rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(PNR_CORES) finish
	syn/check_pnr $(PNR_DIR)

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= fe capture code fft corr_acc peak seq
MUTANT_JOBS  ?= 4

.PHONY: mutants
mutants:
	dv/mutants/run_mutants "$(MUTANT_UNITS)" $(MUTANT_JOBS)

# -----------------------------------------------------------------------------
# Per-landing checks
# -----------------------------------------------------------------------------
.PHONY: ci
ci: lint elab test coverage formal mutants
