// =============================================================================
// ga_model_dpi.svh : reference model and signal generator imports
// =============================================================================

// -----------------------------------------------------------------------------
// Signal generator, 16.368 Msps port samples
// -----------------------------------------------------------------------------
// Samples are packed as {fe_i[1:0], fe_q[1:0]} in bits 3:0.
import "DPI-C" function void ga_sig_init(
  input int  seed,
  input real if_hz,
  input real noise_sigma
);
import "DPI-C" function void ga_sig_add(
  input int  g2_init,
  input real doppler_hz,
  input real code_phase_samples,
  input real cn0_dbhz,
  input int  nav_flip_ms
);
import "DPI-C" function int ga_sig_next();

// -----------------------------------------------------------------------------
// Chain model, bit-exact (mode 0) or double precision (mode 1)
// -----------------------------------------------------------------------------
import "DPI-C" function void ga_mdl_reset();
import "DPI-C" function void ga_mdl_fe_config(
  input int if_step,
  input int osc_offset,
  input int dec_step,
  input int quant_thresh
);
import "DPI-C" function void ga_mdl_capture_begin(input int len_ms);
import "DPI-C" function void ga_mdl_port_sample(input int fe_iq);
import "DPI-C" function int ga_mdl_capture_done();
import "DPI-C" function int ga_mdl_cap_sample(input int s);
import "DPI-C" function int ga_mdl_job(
  input int mode,
  input int g2_init,
  input int dopp,
  input int bin_count,
  input int len_ms,
  input int thresh
);
import "DPI-C" function void ga_mdl_result(
  output int detect,
  output int bin,
  output int phase,
  output int peak1,
  output int peak2,
  output int exp
);
import "DPI-C" function int ga_mdl_g2_for_prn(input int prn);
import "DPI-C" function int ga_mdl_code_chip(input int g2_init, input int chip);

// -----------------------------------------------------------------------------
// Transform model, bit-exact
// -----------------------------------------------------------------------------
// Points are packed as {im[15:0], re[15:0]}, code spectrum points as
// {im[11:0], re[11:0]} in bits 23:0. Pass ids follow the design
// specification: P0 = 0 .. P20 = 20, code load = 32, code stage s = 32 + s.
import "DPI-C" function void ga_mdl_fft_set_input(
  input int n,
  input int re,
  input int im
);
import "DPI-C" function void ga_mdl_fft_set_cs(
  input int p,
  input int re,
  input int im
);
import "DPI-C" function void ga_mdl_fft_corr();
import "DPI-C" function void ga_mdl_code_program(input int g2_init);
import "DPI-C" function int ga_mdl_fft_shift(input int pass);
import "DPI-C" function int ga_mdl_fft_point(
  input int pass,
  input int p
);
import "DPI-C" function int ga_mdl_fft_exp();
import "DPI-C" function int ga_mdl_code_cs(input int p);
import "DPI-C" function int ga_mdl_code_exp();

// Code program on a chip sequence set sample by sample, for a code stream
// driven directly. It returns the number of clipped components.
import "DPI-C" function void ga_mdl_code_chip_set(
  input int n,
  input int bit_value
);
import "DPI-C" function int ga_mdl_code_program_chips();
