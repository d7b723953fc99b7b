# =============================================================================
# Makefile : lint, elaboration, tests and implementation runs
# =============================================================================

SHELL        := /bin/bash
BUILD        ?= build
TOP          ?= ga_acq
RTL_F        := rtl/ga_acq.f
BLOCKS       := ga_acq ga_trk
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
	@for top in $(BLOCKS); do \
	  echo "lint $$top"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f rtl/$$top.f --top-module $$top || exit 1; \
	  slang --quiet -f rtl/$$top.f --top $$top || exit 1; \
	  for f in $$(grep '\.v$$' rtl/$$top.f); do \
	    verible-verilog-format --flagfile=rtl/verible_format.flags --verify $$f || exit 1; \
	  done; \
	done
	@echo "PASS lint and format"

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	@for top in $(BLOCKS); do \
	  echo "elab $$top"; \
	  yosys -q -l $(BUILD)/elab/$$top.log \
	    -p "read_slang -f rtl/$$top.f --top $$top; hierarchy -check -top $$top; script syn/elab.ys" \
	    || exit 1; \
	done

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
SYN_TRK_DIR  := $(BUILD)/syn_trk

# $(call synth_run,top,folder,config,sdc)
define synth_run
	rm -rf $(2) && mkdir -p $(2)
	$(MAKE) -C $(2) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/$(3) NUM_CORES=$$(nproc) synth
	GA_TOP=$(1) GA_NETLIST=$(2)/results/ihp-sg13g2/$(1)/base/1_2_yosys.v GA_SDC=$(CURDIR)/$(4) \
	  sta -no_init -exit syn/sta_synth.tcl | tee $(2)/timing.txt
	syn/report_cells $(2)/reports/ihp-sg13g2/$(1)/base/synth_stat.txt
endef

.PHONY: synth synth-acq synth-trk
synth: synth-acq synth-trk

synth-acq:
	$(call synth_run,ga_acq,$(SYN_DIR),syn/config.mk,syn/constraint.sdc)

synth-trk:
	$(call synth_run,ga_trk,$(SYN_TRK_DIR),syn/trk/config.mk,syn/trk/constraint.sdc)

# -----------------------------------------------------------------------------
# Layout and sign-off timing at the slow and fast corners (outside CI)
# -----------------------------------------------------------------------------
PNR_DIR      := $(BUILD)/pnr
PNR_TRK_DIR  := $(BUILD)/pnr_trk
PNR_CORES    ?= $(shell nproc)

# $(call pnr_run,top,folder,config,gate-level target,netlist variable)
# Both the layout criteria and the cell limit of the layout's own synthesis
# are reported before either failure stops the run. The gate-level tests
# then simulate that same netlist.
define pnr_run
	rm -rf $(2) && mkdir -p $(2)
	$(MAKE) -C $(2) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/$(3) NUM_CORES=$(PNR_CORES) finish
	syn/check_pnr $(2) $(1); layout=$$?; \
	syn/report_cells $(2)/reports/ihp-sg13g2/$(1)/base/synth_stat.txt; cells=$$?; \
	test $$layout -eq 0 && test $$cells -eq 0
	$(MAKE) $(4) $(5)=$(abspath $(2))/results/ihp-sg13g2/$(1)/base/1_2_yosys.v
endef

.PHONY: pnr pnr-acq pnr-trk
pnr: pnr-acq pnr-trk

pnr-acq:
	$(call pnr_run,ga_acq,$(PNR_DIR),syn/config.mk,gl-acq,GL_NETLIST)

pnr-trk:
	$(call pnr_run,ga_trk,$(PNR_TRK_DIR),syn/trk/config.mk,gl-trk,GL_TRK_NETLIST)

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= fe capture code fft corr_acc peak seq
MUTANT_TRK_UNITS ?= trk_buf trk_corr trk_loop trk_regs
MUTANT_JOBS  ?= 4
MUTANT_TRK_JOBS ?= 6

.PHONY: mutants mutants-acq mutants-trk
mutants: mutants-acq mutants-trk

mutants-acq:
	BUILD=$(BUILD) dv/mutants/run_mutants "$(MUTANT_UNITS)" $(MUTANT_JOBS) dv/mutants/mutants.tsv

mutants-trk:
	BUILD=$(BUILD) dv/mutants/run_mutants "$(MUTANT_TRK_UNITS)" $(MUTANT_TRK_JOBS) dv/mutants/mutants_trk.tsv

# -----------------------------------------------------------------------------
# Per-landing checks
# -----------------------------------------------------------------------------
# The acquisition engine's mutant rows run outside CI (make mutants-acq).
# Its RTL is that of release 1.0, and with them make ci runs well past half
# an hour.
.PHONY: ci
ci: lint elab test coverage formal mutants-trk
