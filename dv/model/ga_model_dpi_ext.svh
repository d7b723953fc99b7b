// =============================================================================
// ga_model_dpi_ext.svh : added reference model imports
// =============================================================================

// -----------------------------------------------------------------------------
// Front end and capture
// -----------------------------------------------------------------------------
// Mode 1 runs the mixer and window sums in double precision, so a mode 1 job
// after a mode 1 capture is the whole chain without fixed point.
import "DPI-C" function void ga_mdl_set_fe_mode(input int mode);
import "DPI-C" function int ga_mdl_cap_count();
import "DPI-C" function int ga_mdl_cap_len();
import "DPI-C" function void ga_mdl_cap_write(
  input int s,
  input int nibble
);
import "DPI-C" function void ga_mdl_cap_set_len(input int len_ms);
import "DPI-C" function int ga_mdl_replay_point(
  input int freq,
  input int ms,
  input int n
);

// -----------------------------------------------------------------------------
// Job results
// -----------------------------------------------------------------------------
// Mode 0 gives the peaks scaled by 2^exp, mode 1 the double values.
import "DPI-C" function void ga_mdl_result_real(
  output real peak1,
  output real peak2,
  output real noise_mean
);
import "DPI-C" function void ga_mdl_bin_result(
  input  int bin,
  output int phase,
  output int peak1,
  output int peak2,
  output int exp
);
import "DPI-C" function int ga_mdl_cell_exp(
  input int bin,
  input int ms
);

// -----------------------------------------------------------------------------
// Accumulator snapshots, bit-exact jobs
// -----------------------------------------------------------------------------
import "DPI-C" function void ga_mdl_keep_acc(input int on);
import "DPI-C" function int ga_mdl_acc_word(
  input int bin,
  input int ms,
  input int idx
);
import "DPI-C" function int ga_mdl_acc_exp(
  input int bin,
  input int ms
);

// -----------------------------------------------------------------------------
// Double correlation of one cell
// -----------------------------------------------------------------------------
import "DPI-C" function void ga_mdl_corr_real(
  input int freq,
  input int ms,
  input int g2_init
);
import "DPI-C" function void ga_mdl_corr_real_point(
  input  int  n,
  output real re,
  output real im
);

// -----------------------------------------------------------------------------
// Peak search on given accumulator words
// -----------------------------------------------------------------------------
import "DPI-C" function void ga_mdl_peak_word(
  input int bin,
  input int n,
  input int word
);
import "DPI-C" function void ga_mdl_peak_exp(
  input int bin,
  input int exp
);
import "DPI-C" function void ga_mdl_peak_search(
  input  int bin_count,
  input  int thresh,
  output int detect,
  output int bin,
  output int phase,
  output int peak1,
  output int peak2,
  output int exp
);

// -----------------------------------------------------------------------------
// Model health
// -----------------------------------------------------------------------------
import "DPI-C" function int ga_mdl_overflows();
