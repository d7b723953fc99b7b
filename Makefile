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

.PHONY: all lint elab test
all: lint elab test

include $(sort $(wildcard dv/*/*.mk))

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f $(RTL_F) --top-module $(TOP)
	slang --quiet -f $(RTL_F) --top $(TOP)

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
