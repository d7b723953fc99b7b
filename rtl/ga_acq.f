+incdir+rtl/include
rtl/lib/ga_reset_sync.v
rtl/lib/ga_sram_1p.v
rtl/fe/ga_fe.v
rtl/capture/ga_capture_wipe_rom.v
rtl/capture/ga_capture_wipe.v
rtl/capture/ga_capture.v
rtl/code/ga_code.v
rtl/fft/ga_fft_twiddle.v
rtl/fft/ga_fft_tw.v
rtl/fft/ga_fft_cmul.v
rtl/fft/ga_fft_bfp.v
rtl/fft/ga_fft_dp.v
rtl/fft/ga_fft.v
rtl/corr_acc/ga_corr_acc_mag.v
rtl/corr_acc/ga_corr_acc.v
rtl/peak/ga_peak.v
rtl/seq/ga_regs.v
rtl/seq/ga_seq.v
rtl/top/ga_acq.v
