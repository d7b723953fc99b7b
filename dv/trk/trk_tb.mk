# =============================================================================
# trk_tb.mk : tracking bank top-level testbench build and tests
# =============================================================================

TRK_TB_DIR     := $(BUILD)/trk_tb
TRK_TB_BIN     := $(TRK_TB_DIR)/obj/Vtb_ga_trk
TRK_TB_RTL_F   := rtl/ga_trk.f
TRK_TB_SRCS    := dv/tb/tb_apb_sva.sv dv/trk/tb/tb_trk_port_sva.sv dv/trk/tb/tb_ga_trk.sv
TRK_TB_HDRS    := dv/trk/tb/tb_trk_env.svh dv/trk/tb/tb_trk_tests.svh dv/trk/tb/tb_trk_tests_err.svh \
                  dv/trk/tb/tb_trk_tests_traffic.svh dv/trk/tb/tb_trk_tests_perf.svh \
                  dv/trk/tb/tb_trk_tests_cov.svh dv/trk/tb/tb_trk_tests_mut.svh \
                  dv/trk/tb/tb_trk_tests_gap.svh dv/trk/tb/tb_trk_tests_held.svh \
                  dv/trk/model/ga_trk_model_dpi.svh rtl/include/ga_trk_defs.vh
TRK_TB_RTL     := $(filter %.v,$(shell cat $(TRK_TB_RTL_F)))
TRK_TB_SVA     := $(wildcard dv/trk/sva/*.sv) $(TRK_FLOW_SVA)
TRK_TB_SVA     += dv/trk/formal/ga_trk_buf_prop.sv dv/trk/formal/ga_trk_ram_prop.sv

# Model sources come from dv/trk/trk_model.mk, which sorts ahead of this
# fragment. They are compiled as C with gcc and linked as one archive.
TRK_TB_MODEL_C := $(filter %.c,$(TRK_MODEL_SRCS))
TRK_TB_MODEL_H := $(wildcard dv/trk/model/*.h) sw/include/ga_trk_regs.h
TRK_TB_MODEL_A := $(TRK_TB_DIR)/model/libga_trk_model_tb.a
TRK_TB_CC      ?= gcc
TRK_TB_SVDPI    = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

TRK_TB_VFLAGS  := --binary --timing --assert -j 2 --top-module tb_ga_trk \
                  --timescale 1ns/1ps -Irtl/include -Idv/trk/model -Idv/trk/tb \
                  --x-initial unique --x-assign unique \
                  -Wno-fatal -Wno-lint -Wno-style \
                  -CFLAGS -O2 -LDFLAGS -lm \
                  --Mdir $(TRK_TB_DIR)/obj

# -----------------------------------------------------------------------------
# Build, shared by every tracking bank test
# -----------------------------------------------------------------------------
$(TRK_TB_MODEL_A): $(TRK_TB_MODEL_C) $(TRK_TB_MODEL_H)
	@mkdir -p $(dir $@)
	@test -n "$(TRK_TB_MODEL_C)" || { echo "trk_tb: TRK_MODEL_SRCS is empty"; exit 1; }
	rm -f $@
	for f in $(TRK_TB_MODEL_C); do \
	  $(TRK_TB_CC) -O2 -std=c99 -Idv/trk/model -Isw/include -I$(TRK_TB_SVDPI) -c $$f \
	    -o $(dir $@)$$(basename $${f%.c}).o || exit 1; \
	done
	ar rcs $@ $(addprefix $(dir $@),$(notdir $(TRK_TB_MODEL_C:.c=.o)))

# Verilator's own make does not see a change of the model archive, so the
# binary is removed first to have it linked again.
$(TRK_TB_BIN): $(TRK_TB_SRCS) $(TRK_TB_HDRS) $(TRK_TB_RTL) $(TRK_TB_SVA) $(TRK_TB_MODEL_A) \
               $(TRK_TB_RTL_F) dv/trk/trk_tb.mk
	@mkdir -p $(TRK_TB_DIR)
	rm -f $@
	$(VERILATOR) $(TRK_TB_VFLAGS) -f $(TRK_TB_RTL_F) $(TRK_TB_SVA) $(TRK_TB_SRCS) \
	  $(abspath $(TRK_TB_MODEL_A)) \
	  > $(TRK_TB_DIR)/build.txt 2>&1 || { tail -n 40 $(TRK_TB_DIR)/build.txt; exit 1; }

.PHONY: trk-tb-build
trk-tb-build: $(TRK_TB_BIN)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# $(call trk_tb_run,test,seed,simulator seed): the binary must exit cleanly
# and print its own PASS line, so a crash or an early $finish reads as a
# failure. The simulator seed sets the random power-up state of flops and RAMs.
define trk_tb_run
	@set -o pipefail; \
	if $(TRK_TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(3) +test=$(1) +seed=$(2) \
	     2>&1 | tee $(TRK_TB_DIR)/$(1).txt && grep -q '^TB PASS' $(TRK_TB_DIR)/$(1).txt; \
	then echo "PASS $(1) seed $(2)"; else echo "FAIL $(1) seed $(2)"; exit 1; fi
endef

TESTS += trk_single trk_multi trk_edges trk_regs trk_late trk_traffic

.PHONY: test-trk_single test-trk_multi test-trk_edges test-trk_regs test-trk_late test-trk_traffic

test-trk_single: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_single,1105,11)

test-trk_multi: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_multi,2202,22)

test-trk_edges: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_edges,3303,33)

test-trk_regs: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_regs,4404,44)

test-trk_late: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_late,5505,55)

test-trk_traffic: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_traffic,7707,77)

# Errors, limits and reset
TESTS += trk_err_cmd trk_err_window trk_err_overrun trk_err_fifo trk_err_sat trk_err_seq \
         trk_err_reset

.PHONY: test-trk_err_cmd test-trk_err_window test-trk_err_overrun test-trk_err_fifo \
        test-trk_err_sat test-trk_err_seq test-trk_err_reset

test-trk_err_cmd: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_err_cmd,6601,61)

test-trk_err_window: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_err_window,6602,62)

test-trk_err_overrun: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_err_overrun,6603,63)

test-trk_err_fifo: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_err_fifo,6604,64)

test-trk_err_sat: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_err_sat,6605,65)

test-trk_err_seq: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_err_seq,6606,66)

test-trk_err_reset: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_err_reset,6607,67)
# Short runs of the performance scenarios of dv/trk/trk_accept.mk, decided by
# the comparison with the model alone
TESTS += trk_perf_pullin trk_perf_steady trk_perf_fxp trk_perf_dyn trk_perf_lost

.PHONY: test-trk_perf_pullin test-trk_perf_steady test-trk_perf_fxp test-trk_perf_dyn \
        test-trk_perf_lost

test-trk_perf_pullin: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_perf_pullin,6601,61)

test-trk_perf_steady: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_perf_steady,6602,62)

test-trk_perf_fxp: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_perf_fxp,6603,63)

test-trk_perf_dyn: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_perf_dyn,6604,64)

test-trk_perf_lost: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_perf_lost,6605,65)

# Build step alone, used by the mutant runs
build-trk_%: $(TRK_TB_BIN)
	@true

# Cases the other tests leave open
TESTS       += trk_gap_ovr_snap trk_gap_tic_lanes trk_gap_win_cmd trk_gap_tic_limits trk_gap_drop \
               trk_gap_coef_wait trk_gap_lost_cmd trk_gap_stale_cmd trk_gap_ovr_write

.PHONY: test-trk_gap_ovr_snap test-trk_gap_tic_lanes test-trk_gap_win_cmd \
        test-trk_gap_tic_limits test-trk_gap_drop test-trk_gap_coef_wait test-trk_gap_lost_cmd \
        test-trk_gap_stale_cmd test-trk_gap_ovr_write

test-trk_gap_ovr_snap: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_gap_ovr_snap,8801,81)

test-trk_gap_tic_lanes: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_gap_tic_lanes,8802,82)

test-trk_gap_win_cmd: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_gap_win_cmd,8803,83)

test-trk_gap_tic_limits: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_gap_tic_limits,8804,84)

test-trk_gap_drop: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_gap_drop,8805,85)

test-trk_gap_coef_wait: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_gap_coef_wait,8806,86)

test-trk_gap_lost_cmd: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_gap_lost_cmd,8808,88)

test-trk_gap_stale_cmd: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_gap_stale_cmd,8809,89)

test-trk_gap_ovr_write: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_gap_ovr_write,8807,87)

# Slots held at the interlock while their channel changes
TESTS += trk_gap_held_cmd trk_gap_held_tic

.PHONY: test-trk_gap_held_cmd test-trk_gap_held_tic

test-trk_gap_held_cmd: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_gap_held_cmd,8810,90)

test-trk_gap_held_tic: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_gap_held_tic,8811,91)

# Coverage tests
TESTS += trk_cov_limits trk_cov_tic trk_cov_interlock trk_cov_ovr_read

.PHONY: test-trk_cov_limits test-trk_cov_tic test-trk_cov_interlock test-trk_cov_ovr_read

test-trk_cov_limits: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_cov_limits,8801,81)

test-trk_cov_tic: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_cov_tic,8802,82)

test-trk_cov_interlock: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_cov_interlock,8803,83)

test-trk_cov_ovr_read: $(TRK_TB_BIN)
	$(call trk_tb_run,trk_cov_ovr_read,8804,84)
