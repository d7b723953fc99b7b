# =============================================================================
# tb_control.mk : queue, abort, reset and register header tests
# =============================================================================

CTRL_TESTS   := top_abort top_abort_push top_abort_units top_abort_take top_queue top_apb_random \
                top_apb_random_2 top_reset top_regs_header
CTRL_HDR_BIN := $(TB_DIR)/test_regs_header
CTRL_HDR_TXT := $(TB_DIR)/regs_header.txt

TESTS        += $(CTRL_TESTS)

.PHONY: $(addprefix test-,$(CTRL_TESTS)) $(addprefix build-,$(CTRL_TESTS))

# -----------------------------------------------------------------------------
# Register header dump
# -----------------------------------------------------------------------------
$(CTRL_HDR_BIN): dv/tb/test_regs_header.c sw/include/ga_acq_regs.h dv/tb/tb_control.mk
	@mkdir -p $(dir $@)
	$(TB_CC) -std=c99 -Wall -Werror -Isw/include -o $@ $<

$(CTRL_HDR_TXT): $(CTRL_HDR_BIN)
	$(CTRL_HDR_BIN) > $@

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test-top_abort: $(TB_BIN)
	$(call tb_run,top_abort,1201,1)

test-top_abort_push: $(TB_BIN)
	$(call tb_run,top_abort_push,1202,1)

test-top_abort_units: $(TB_BIN)
	$(call tb_run,top_abort_units,1207,1)

test-top_abort_take: $(TB_BIN)
	$(call tb_run,top_abort_take,1207,1)

test-top_queue: $(TB_BIN)
	$(call tb_run,top_queue,1203,1)

test-top_apb_random: $(TB_BIN)
	$(call tb_run,top_apb_random,1204,1)

test-top_apb_random_2: $(TB_BIN)
	$(call tb_run,top_apb_random_2,1208,2)

test-top_reset: $(TB_BIN)
	$(call tb_run,top_reset,1205,1)

# The header dump is handed to the simulation in the simulator seed argument
# of tb_run, which has no slot of its own for a plusarg.
test-top_regs_header: $(TB_BIN) $(CTRL_HDR_TXT)
	$(call tb_run,top_regs_header,1206,1 +regs_header=$(CTRL_HDR_TXT))

$(addprefix build-,$(CTRL_TESTS)): $(TB_BIN)
	@true

build-top_regs_header: $(CTRL_HDR_TXT)
