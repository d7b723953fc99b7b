# =============================================================================
# sta_synth.tcl : slow-corner timing of the synthesized netlist
# =============================================================================

set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
set sram     $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib

read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob $sram/RM_IHPSG13_1P_*_slow_1p08V_125C.lib] {
  read_liberty $lib
}
read_verilog $::env(GA_NETLIST)
link_design $::env(GA_TOP)
read_sdc $::env(GA_SDC)

# Wire load is not modelled before placement, so this is a logic-depth check.
# The reset net is buffered only at placement, so recovery and removal are
# left to the layout run.
set sta_recovery_removal_checks_enabled 0
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded
report_worst_slack -max
report_tns
