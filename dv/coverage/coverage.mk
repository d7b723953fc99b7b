# =============================================================================
# coverage.mk : line, branch and cover point coverage of top-level tests
# =============================================================================

COV_DIR      := $(BUILD)/coverage
COV_TB_DIR   := $(COV_DIR)/tb
COV_BIN      := $(COV_TB_DIR)/obj/Vtb_ga_acq
COV_DAT_DIR  := $(COV_DIR)/dat
COV_LOG_DIR  := $(COV_DIR)/logs
COV_DATA     := $(COV_DIR)/coverage.dat
COV_SRCS     := dv/coverage/cover_points.sv
COV_LAUNCH   := dv/coverage/cov_launch
COV_JOBS     ?= $(shell nproc)

# The configuration function of the coverage points is one huge C++ function,
# so it is split to keep the -O2 compile near one minute instead of eight.
COV_VFLAGS   := --coverage-line --coverage-user --output-split-cfuncs 500

# -----------------------------------------------------------------------------
# Sub-make on the dv/tb rules
# -----------------------------------------------------------------------------
# The testbench is built and run by the rules of dv/tb/*.mk with the build
# folder, the extra checker and the Verilator flags overridden. TB_HDRS only
# lists prerequisites, so this file joins it to rebuild on a flag change.
# Recipes are expanded after every fragment is read, so the tb variables are
# complete.
COV_MAKE     = COV_BIN=$(COV_BIN) COV_DAT_DIR=$(COV_DAT_DIR) \
               $(MAKE) --no-print-directory TB_DIR=$(COV_TB_DIR) \
                 TB_SRCS="$(TB_SRCS) $(COV_SRCS)" TB_HDRS="$(TB_HDRS) dv/coverage/coverage.mk" \
                 VERILATOR="$(VERILATOR) $(COV_VFLAGS)"

# Tests run with the launcher in place of the binary. It is a source file
# older than the testbench sources, so -o stops make from rebuilding it.
COV_RUN      = $(COV_MAKE) TB_BIN=$(COV_LAUNCH) -o $(COV_LAUNCH)

# A top-level test is a registered test whose target depends on the
# testbench binary, so with the launcher in its place the target names the
# launcher in the make database.
COV_FIND     = $(COV_RUN) -pq 2>/dev/null | \
               sed -n 's|^test-\([A-Za-z0-9_]*\):.* $(COV_LAUNCH)\( .*\)\{0,1\}$$|\1|p'

# -----------------------------------------------------------------------------
# Coverage run
# -----------------------------------------------------------------------------
# The two blocks are measured in turn, and the target fails if either fails.
.PHONY: coverage coverage-acq coverage-trk
coverage:
	@acq=0; trk=0; \
	$(MAKE) --no-print-directory coverage-acq || acq=1; \
	$(MAKE) --no-print-directory coverage-trk || trk=1; \
	[ $$acq = 0 ] || echo "COVERAGE FAIL  ga_acq, see $(COV_DIR)/report.txt"; \
	[ $$trk = 0 ] || echo "COVERAGE FAIL  ga_trk, see $(COV_TRK_DIR)/report.txt"; \
	[ $$acq = 0 ] && [ $$trk = 0 ]

# FFT_COV_TESTS, from dv/fft/fft.mk, run on a build of the transform
# testbench that counts only the cover points inside ga_fft.
coverage-acq:
	@rm -rf $(COV_DAT_DIR) $(COV_LOG_DIR) $(COV_DATA) $(COV_DIR)/annotate
	@mkdir -p $(COV_DAT_DIR) $(COV_LOG_DIR)
	$(COV_MAKE) $(COV_BIN)
	@set -u; \
	found=" $$($(COV_FIND) | tr '\n' ' ') "; \
	tests=""; \
	for t in $(TESTS); do case "$$found" in *" $$t "*) tests="$$tests $$t" ;; esac; done; \
	[ -n "$$tests" ] || { echo "coverage: no top-level tests found"; exit 1; }; \
	echo "coverage: running$$tests"; \
	printf '%s\n' $$tests | xargs -P $(COV_JOBS) -I{} sh -c \
	  '$(COV_RUN) test-{} > $(COV_LOG_DIR)/{}.log 2>&1; \
	   echo $$? > $(COV_LOG_DIR)/{}.rc'; \
	for t in $(FFT_COV_TESTS); do \
	  $(MAKE) --no-print-directory cov-$$t COV_DAT_DIR=$(COV_DAT_DIR) > $(COV_LOG_DIR)/$$t.log 2>&1; \
	  echo $$? > $(COV_LOG_DIR)/$$t.rc; \
	  tests="$$tests $$t"; \
	done; \
	fail=0; \
	for t in $$tests; do \
	  rc=$$(cat $(COV_LOG_DIR)/$$t.rc 2>/dev/null || echo 1); \
	  case " $(TESTS_XFAIL) " in *" $$t "*) xfail=1 ;; *) xfail=0 ;; esac; \
	  if [ "$$rc" = 0 ] && [ -f $(COV_DAT_DIR)/$$t.dat ]; then result=PASS; \
	  elif [ "$$rc" = 0 ]; then result="FAIL (no coverage data)"; fail=1; \
	  elif [ $$xfail = 1 ]; then result="XFAIL (not counted)"; \
	  else result=FAIL; fail=1; fi; \
	  [ "$$result" = PASS ] || rm -f $(COV_DAT_DIR)/$$t.dat; \
	  printf '%-24s %s\n' "$$result" "$$t"; \
	done; \
	verilator_coverage --write $(COV_DATA) $(COV_DAT_DIR)/*.dat || exit 1; \
	verilator_coverage --annotate $(COV_DIR)/annotate $(COV_DATA) > /dev/null || exit 1; \
	dv/coverage/cov_report $(COV_DATA) --files $(RTL_F) --exclusions dv/coverage/exclusions.txt \
	  --covers $(COV_SRCS) --tests $(COV_DAT_DIR) --uncovered $(COV_DIR)/uncovered.txt | tee $(COV_DIR)/report.txt; \
	report=$${PIPESTATUS[0]}; \
	[ $$fail = 0 ] || echo "COVERAGE FAIL  a test failed on the coverage build, see $(COV_LOG_DIR)"; \
	[ $$fail = 0 ] && [ $$report = 0 ]

# -----------------------------------------------------------------------------
# Tracking bank
# -----------------------------------------------------------------------------
COV_TRK_DIR     := $(COV_DIR)/trk
COV_TRK_TB_DIR  := $(COV_TRK_DIR)/tb
COV_TRK_BIN     := $(COV_TRK_TB_DIR)/obj/Vtb_ga_trk
COV_TRK_DAT_DIR := $(COV_TRK_DIR)/dat
COV_TRK_LOG_DIR := $(COV_TRK_DIR)/logs
COV_TRK_DATA    := $(COV_TRK_DIR)/coverage.dat
COV_TRK_SRCS    := dv/coverage/trk_cover_points.sv
COV_TRK_EXCL    := dv/coverage/trk_exclusions.txt
COV_TRK_UNITS   := ga_trk_buf ga_trk_corr ga_trk_lane ga_trk_loop ga_trk_regs

# Top-level tests of tb_ga_trk left out of the coverage run
COV_TRK_SKIP    :=

# The build runs alone, so it takes every core instead of the two of the
# test build. The launcher's settings are passed as make arguments, because
# this file sets them for ga_acq and make exports its own value of a
# variable taken from the environment.
COV_TRK_MAKE    = $(MAKE) --no-print-directory COV_BIN=$(COV_TRK_BIN) COV_DAT_DIR=$(COV_TRK_DAT_DIR) \
                    TRK_TB_DIR=$(COV_TRK_TB_DIR) \
                    TRK_TB_SRCS="$(TRK_TB_SRCS) $(COV_TRK_SRCS)" \
                    TRK_TB_HDRS="$(TRK_TB_HDRS) dv/coverage/coverage.mk" \
                    VERILATOR="$(VERILATOR) $(COV_VFLAGS) --build-jobs $(COV_JOBS)"
COV_TRK_RUN     = $(COV_TRK_MAKE) TRK_TB_BIN=$(COV_LAUNCH) -o $(COV_LAUNCH)
COV_TRK_FIND    = $(COV_TRK_RUN) -pq 2>/dev/null | \
                  sed -n 's|^test-\([A-Za-z0-9_]*\):.* $(COV_LAUNCH)\( .*\)\{0,1\}$$|\1|p'

coverage-trk:
	@rm -rf $(COV_TRK_DAT_DIR) $(COV_TRK_LOG_DIR) $(COV_TRK_DATA) $(COV_TRK_DIR)/annotate
	@mkdir -p $(COV_TRK_DAT_DIR) $(COV_TRK_LOG_DIR)
	$(COV_TRK_MAKE) $(COV_TRK_BIN)
	@set -u; \
	found=" $$($(COV_TRK_FIND) | tr '\n' ' ') "; \
	tests=""; \
	for t in $(TESTS); do \
	  case " $(COV_TRK_SKIP) " in *" $$t "*) continue ;; esac; \
	  case "$$found" in *" $$t "*) tests="$$tests $$t" ;; esac; \
	done; \
	[ -n "$$tests" ] || { echo "coverage-trk: no top-level tests found"; exit 1; }; \
	echo "coverage-trk: running$$tests"; \
	printf '%s\n' $$tests | xargs -P $(COV_JOBS) -I{} sh -c \
	  '$(COV_TRK_RUN) test-{} > $(COV_TRK_LOG_DIR)/{}.log 2>&1; \
	   echo $$? > $(COV_TRK_LOG_DIR)/{}.rc'; \
	fail=0; \
	for t in $$tests; do \
	  rc=$$(cat $(COV_TRK_LOG_DIR)/$$t.rc 2>/dev/null || echo 1); \
	  case " $(TESTS_XFAIL) " in *" $$t "*) xfail=1 ;; *) xfail=0 ;; esac; \
	  if [ "$$rc" = 0 ] && [ -f $(COV_TRK_DAT_DIR)/$$t.dat ]; then result=PASS; \
	  elif [ "$$rc" = 0 ]; then result="FAIL (no coverage data)"; fail=1; \
	  elif [ $$xfail = 1 ]; then result="XFAIL (not counted)"; \
	  else result=FAIL; fail=1; fi; \
	  [ "$$result" = PASS ] || rm -f $(COV_TRK_DAT_DIR)/$$t.dat; \
	  printf '%-24s %s\n' "$$result" "$$t"; \
	done; \
	verilator_coverage --write $(COV_TRK_DATA) $(COV_TRK_DAT_DIR)/*.dat || exit 1; \
	verilator_coverage --annotate $(COV_TRK_DIR)/annotate $(COV_TRK_DATA) > /dev/null || exit 1; \
	dv/coverage/cov_report $(COV_TRK_DATA) --files $(TRK_TB_RTL_F) --exclusions $(COV_TRK_EXCL) \
	  --covers $(COV_TRK_SRCS) --tests $(COV_TRK_DAT_DIR) --uncovered $(COV_TRK_DIR)/uncovered.txt \
	  --units $(COV_TRK_UNITS) --checker-covers list | tee $(COV_TRK_DIR)/report.txt; \
	report=$${PIPESTATUS[0]}; \
	[ $$fail = 0 ] || echo "COVERAGE FAIL  a test failed on the coverage build, see $(COV_TRK_LOG_DIR)"; \
	[ $$fail = 0 ] && [ $$report = 0 ]
