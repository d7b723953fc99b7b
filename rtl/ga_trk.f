+incdir+rtl/include
rtl/lib/ga_reset_sync.v
rtl/lib/ga_sram_1p.v
rtl/trk/ga_trk_buf.v
rtl/trk/ga_trk_corr_code.v
rtl/trk/ga_trk_corr_front.v
rtl/trk/ga_trk_lane_bound.v
rtl/trk/ga_trk_lane_chip.v
rtl/trk/ga_trk_lane_carrier.v
rtl/trk/ga_trk_lane_mix.v
rtl/trk/ga_trk_lane_sum.v
rtl/trk/ga_trk_lane_acc.v
rtl/trk/ga_trk_corr_lanes.v
rtl/trk/ga_trk_corr_queue.v
rtl/trk/ga_trk_corr_slot.v
rtl/trk/ga_trk_corr_snap.v
rtl/trk/ga_trk_corr_tic.v
rtl/trk/ga_trk_corr.v
rtl/trk/ga_trk_loop_coef.v
rtl/trk/ga_trk_loop_cordic.v
rtl/trk/ga_trk_loop_ctl.v
rtl/trk/ga_trk_loop_disc.v
rtl/trk/ga_trk_loop_div.v
rtl/trk/ga_trk_loop_mac.v
rtl/trk/ga_trk_loop_path.v
rtl/trk/ga_trk_loop_seq.v
rtl/trk/ga_trk_loop_status.v
rtl/trk/ga_trk_loop_ucode.v
rtl/trk/ga_trk_loop.v
rtl/trk/ga_trk_regs.v
rtl/trk/ga_trk.v
