# =============================================================================
# synth_gate.tcl : flow synthesis with clock gating of enabled flops
# =============================================================================

# Every group of flops that shares a clock enable gets one integrated clock
# gate in place of its enable multiplexers, just before the flow maps the
# flops. The flow's own script runs unchanged around it.
proc dfflibmap {args} {
  yosys clockgate -pos sg13g2_lgcp_1 GATE:CLK:GCLK -min_net_size 4
  yosys dfflibmap {*}$args
}

source $::env(SCRIPTS_DIR)/synth.tcl
