# =============================================================================
# constraint.sdc : ga_trk clock and port delays
# =============================================================================

current_design ga_trk

set clk_period 15.27
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 0.3 [get_clocks clk]

# Hold is checked on one clock edge at launch and capture, where cycle jitter
# does not apply, so it carries skew margin only.
set_clock_uncertainty -hold 0.1 [get_clocks clk]

# Ports
# rst_n is asynchronous and synchronized inside, so it is not timed.
set data_inputs [all_inputs -no_clocks]
set_false_path -from [get_ports rst_n]

set_input_delay  -max [expr {0.30 * $clk_period}] -clock clk $data_inputs
set_input_delay  -min [expr {0.05 * $clk_period}] -clock clk $data_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.00 * $clk_period}] -clock clk [all_outputs]
