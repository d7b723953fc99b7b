# =============================================================================
# macro_rows.tcl : ga_trk SRAM macro rows for syn/macro_place.tcl
# =============================================================================

# The correlator's three memories (block buffer, channel state and control
# rows) share the upper row, and the loop state and report memories take
# the lower row. The lower row ends at the right core edge, so that the
# report RAM sits near the APB pins, which placement puts on the right
# edge. Its read data reach prdata in the same cycle, and from the middle
# of the die that path kept only 0.13 ns of slow-corner setup slack.
set upper_row {
  RM_IHPSG13_1P_256x64_c2_bm_bist u_buf_ram
  RM_IHPSG13_1P_256x64_c2_bm_bist u_state_ram
  RM_IHPSG13_1P_256x64_c2_bm_bist u_ctl_ram
}
set lower_row {
  RM_IHPSG13_1P_256x64_c2_bm_bist u_loop_ram
  RM_IHPSG13_1P_256x64_c2_bm_bist u_rpt_ram
}
set lower_row_right 1
