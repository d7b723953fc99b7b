# =============================================================================
# gl.mk : gate-level simulation of the synthesized netlist
# =============================================================================

GL_DIR      := $(BUILD)/gl
GL_NETLIST  := $(BUILD)/syn/results/ihp-sg13g2/$(TOP)/base/1_2_yosys.v
GL_SEED     ?= 101
GL_IVERILOG ?= iverilog
GL_VVP      ?= vvp
GL_CELLS     = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GL_SRAM      = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
GL_MODELS    = $(GL_CELLS)/sg13g2_udp.v $(GL_CELLS)/sg13g2_stdcell.v \
               $(GL_SRAM)/RM_IHPSG13_1P_core_behavioral_bm_bist.v

GL_FLAGS    := -g2012 -gno-specify -s tb_gl

.PHONY: gl gl-build test-gl_reset_x test-gl_single_bin
gl: test-gl_reset_x test-gl_single_bin

# -----------------------------------------------------------------------------
# Netlist, model results and simulator build
# -----------------------------------------------------------------------------
$(GL_NETLIST): $(TB_RTL) $(wildcard rtl/include/*.vh) $(RTL_F) syn/config.mk syn/constraint.sdc
	$(MAKE) synth-acq

$(GL_DIR)/gl_expect: dv/gl/gl_expect.c dv/model/ga_model.c dv/model/ga_siggen.c dv/model/ga_model.h
	@mkdir -p $(GL_DIR)
	gcc -O2 -std=c99 -Wall -Wextra -Idv/model -o $@ $(filter %.c,$^) -lm

$(GL_DIR)/tb_gl.vvp: dv/gl/tb_gl.sv $(GL_NETLIST) dv/gl/gl.mk
	@mkdir -p $(GL_DIR)
	@echo "gl: netlist of $$(grep -c '^  sg13g2_' $(GL_NETLIST)) standard cells and" \
	  "$$(grep -c '^  RM_IHPSG13_' $(GL_NETLIST)) SRAM macros"
	macros=$$(grep -o '^  RM_IHPSG13_[A-Za-z0-9_]*' $(GL_NETLIST) | sort -u); \
	models="$(GL_MODELS) $$(for m in $$macros; do echo $(GL_SRAM)/$$m.v; done)"; \
	for f in $$models; do test -f $$f || { echo "gl: missing $$f"; exit 1; }; done; \
	$(GL_IVERILOG) $(GL_FLAGS) -o $@ dv/gl/tb_gl.sv $(GL_NETLIST) $$models \
	  > $(GL_DIR)/build.txt 2>&1 || { grep -v 'sorry: ifnone' $(GL_DIR)/build.txt | tail -n 40; exit 1; }

gl-build: $(GL_DIR)/tb_gl.vvp

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# $(call gl_run,test): the simulator must print the test's own PASS line.
define gl_run
	@set -o pipefail; \
	if $(GL_VVP) -n $(GL_DIR)/tb_gl.vvp +test=$(1) +gl_dir=$(GL_DIR) 2>&1 | tee $(GL_DIR)/$(1).txt && \
	   grep -q '^GL PASS' $(GL_DIR)/$(1).txt; \
	then echo "PASS $(1)"; else echo "FAIL $(1)"; exit 1; fi
endef

test-gl_reset_x: $(GL_DIR)/tb_gl.vvp
	$(call gl_run,gl_reset_x)

test-gl_single_bin: $(GL_DIR)/tb_gl.vvp $(GL_DIR)/gl_expect
	rm -f $(GL_DIR)/gl_job.hex $(GL_DIR)/gl_samples.hex $(GL_DIR)/gl_expect.hex
	$(GL_DIR)/gl_expect $(GL_SEED) $(GL_DIR)
	$(call gl_run,gl_single_bin)
