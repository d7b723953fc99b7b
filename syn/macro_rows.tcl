# =============================================================================
# macro_rows.tcl : ga_acq SRAM macro rows for syn/macro_place.tcl
# =============================================================================

set upper_row {
  RM_IHPSG13_1P_1024x32_c2_bm_bist u_code
  RM_IHPSG13_1P_1024x16_c2_bm_bist u_code
  RM_IHPSG13_1P_512x64_c2_bm_bist  u_bank0
  RM_IHPSG13_1P_512x64_c2_bm_bist  u_bank1
}
set lower_row {
  RM_IHPSG13_1P_64x64_c2_bm_bist   u_regs
  RM_IHPSG13_1P_512x8_c3_bm_bist   u_corr_acc
  RM_IHPSG13_1P_512x64_c2_bm_bist  u_corr_acc
  RM_IHPSG13_1P_4096x16_c3_bm_bist u_capture
}
