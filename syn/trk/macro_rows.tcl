# =============================================================================
# macro_rows.tcl : ga_trk SRAM macro rows for syn/macro_place.tcl
# =============================================================================

# The correlator's three memories (block buffer, channel state and control
# rows) share the upper row; the loop state and report memories, whose
# users are the loop engine and the registers unit, take the lower row.
set upper_row {
  RM_IHPSG13_1P_256x64_c2_bm_bist u_buf_ram
  RM_IHPSG13_1P_256x64_c2_bm_bist u_state_ram
  RM_IHPSG13_1P_256x64_c2_bm_bist u_ctl_ram
}
set lower_row {
  RM_IHPSG13_1P_256x64_c2_bm_bist u_loop_ram
  RM_IHPSG13_1P_256x64_c2_bm_bist u_rpt_ram
}
