# =============================================================================
# constraint.sdc : 65.472 MHz clock and port delays
# =============================================================================

current_design ga_acq

set clk_period 15.27
create_clock -name clk -period $clk_period [get_ports clk]

# Setup and hold carry the same 0.3 ns. The final timing is taken after
# clock tree synthesis with propagated clocks, so clock skew is computed, and
# no derate is set: for hold the uncertainty is the whole allowance for
# on-chip variation between the launch and capture clock paths.
set_clock_uncertainty 0.3 [get_clocks clk]

# Ports
# rst_n is asynchronous and synchronized inside, so it is not timed.
set data_inputs [all_inputs -no_clocks]
set_false_path -from [get_ports rst_n]

set_input_delay  -max [expr {0.30 * $clk_period}] -clock clk $data_inputs
set_input_delay  -min [expr {0.05 * $clk_period}] -clock clk $data_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.00 * $clk_period}] -clock clk [all_outputs]
