// =============================================================================
// ga_fft_sva.sv : transform engine bank, stream and pulse checks
// =============================================================================

module ga_fft_sva #(
    parameter int LOG2N = 11
) (
    input logic             clk,
    input logic             rst_n,
    input logic             seq_abort,
    input logic             seq_p20_grant,
    input logic             bank0_rd,
    input logic             bank0_wr,
    input logic             bank1_rd,
    input logic             bank1_wr,
    input logic             rd_en_s0,
    input logic             rd_bank_s0,
    input logic             md_p10,
    input logic             md_p20,
    input logic             md_code11,
    input logic             md_pair_in,
    input logic             ctl_stream,
    input logic             rep_take,
    input logic             load_take,
    input logic             pend_s10,
    input logic             bf1_s9,
    input logic             ret_ev,
    input logic             tok_s3,
    input logic             tok_s4,
    input logic             half_s4,
    input logic [     15:0] cm_w_re_s5,
    input logic [     15:0] cm_w_im_s5,
    input logic [     15:0] cm_dc_s6,
    input logic [     15:0] cm_cd_s6,
    input logic [      2:0] bf_shift,
    input logic             fft_busy,
    input logic             fft_done,
    input logic             fft_pass_done,
    input logic             fft_rep_start,
    input logic             fft_code_start,
    input logic             fft_code_wr_en,
    input logic             fft_code_exp_valid,
    input logic             fft_code_rd_en,
    input logic             fft_p20_start,
    input logic             fft_out_valid,
    input logic [LOG2N-2:0] fft_out_idx
);

  localparam int SHIFT_MAX = 6;

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic sva_rd_en_q;
  logic sva_rd_bank_q;
  logic sva_out_valid_q;
  logic sva_grant_q;
  logic sva_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_rd_en_q     <= 1'b0;
      sva_rd_bank_q   <= 1'b0;
      sva_out_valid_q <= 1'b0;
      sva_grant_q     <= 1'b0;
      sva_abort_q     <= 1'b0;
    end else begin
      sva_rd_en_q     <= rd_en_s0;
      sva_rd_bank_q   <= rd_bank_s0;
      sva_out_valid_q <= fft_out_valid;
      sva_grant_q     <= seq_p20_grant;
      sva_abort_q     <= seq_abort;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank ports
  // ---------------------------------------------------------------------------
  a_bank0_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank0_rd && bank0_wr));

  a_bank1_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank1_rd && bank1_wr));

  a_rd_banks_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rd_en_s0 && sva_rd_en_q && rd_bank_s0 == sva_rd_bank_q));

  a_p10_rd_every_second :
  assert property (@(posedge clk) disable iff (!rst_n) !(md_p10 && rd_en_s0 && sva_rd_en_q));

  a_no_rd_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !(ctl_stream && rd_en_s0));

  a_no_bank_wr_in_p20 :
  assert property (@(posedge clk) disable iff (!rst_n) !(md_p20 && (bank0_wr || bank1_wr)));

  // ---------------------------------------------------------------------------
  // Write staging
  // ---------------------------------------------------------------------------
  a_pend_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(pend_s10 && (bf1_s9 || load_take)));

  a_ret_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !(ret_ev && !fft_busy));

  // The operand registers at s5 load on every cycle, so a P10 word must stay
  // two cycles at s4 and the second word of a pair must follow the first.
  a_p10_word_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) md_p10 && tok_s4 |=> !tok_s4);

  a_pair_second_word :
  assert property (@(posedge clk) disable iff (!rst_n) md_pair_in && tok_s4 && !half_s4 |-> tok_s3);

  a_stream_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(rep_take && load_take));

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) bf_shift <= SHIFT_MAX);

  // ---------------------------------------------------------------------------
  // Multiplier pre-adders
  // ---------------------------------------------------------------------------
  // The twiddle and code sums are kept to 16 bits and must equal the exact
  // integer sums.
  a_cmul_dc_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ##1
    (int'($signed(
      cm_dc_s6
  )) == $past(
      int'($signed(cm_w_im_s5)) - int'($signed(cm_w_re_s5))
  )));

  a_cmul_cd_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ##1
    (int'($signed(
      cm_cd_s6
  )) == $past(
      int'($signed(cm_w_re_s5)) + int'($signed(cm_w_im_s5))
  )));

  // ---------------------------------------------------------------------------
  // Code RAM port
  // ---------------------------------------------------------------------------
  a_code_wr_in_code11 :
  assert property (@(posedge clk) disable iff (!rst_n) !(fft_code_wr_en && !md_code11));

  a_code_rd_in_p10 :
  assert property (@(posedge clk) disable iff (!rst_n) !(fft_code_rd_en && !md_p10));

  // ---------------------------------------------------------------------------
  // Output stream
  // ---------------------------------------------------------------------------
  a_out_in_p20 :
  assert property (@(posedge clk) disable iff (!rst_n) !(fft_out_valid && !md_p20));

  a_out_ends_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(sva_out_valid_q && !fft_out_valid && fft_out_idx != '0));

  a_p20_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(fft_p20_start && !sva_grant_q));

  // ---------------------------------------------------------------------------
  // Pulses and abort
  // ---------------------------------------------------------------------------
  a_done_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !((fft_done || fft_pass_done) && !fft_busy));

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(sva_abort_q && (fft_busy || fft_done || fft_pass_done || fft_rep_start ||
      fft_code_start || fft_code_wr_en || fft_code_exp_valid || fft_code_rd_en ||
      fft_p20_start || fft_out_valid || bank0_wr || bank1_wr)));

endmodule

bind ga_fft ga_fft_sva #(
    .LOG2N(LOG2N)
) u_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_abort         (seq_abort),
    .seq_p20_grant     (seq_p20_grant),
    .bank0_rd          (bank0_rd),
    .bank0_wr          (bank0_wr),
    .bank1_rd          (bank1_rd),
    .bank1_wr          (bank1_wr),
    .rd_en_s0          (rd_en_s0),
    .rd_bank_s0        (rd_bank_s0),
    .md_p10            (md_p10),
    .md_p20            (md_p20),
    .md_code11         (md_code11),
    .md_pair_in        (md_pair_in),
    .ctl_stream        (ctl_stream),
    .rep_take          (rep_take),
    .load_take         (load_take),
    .pend_s10          (u_dp.dp_pend_s10),
    .bf1_s9            (u_dp.dp_bf1_s9),
    .ret_ev            (dp_ret_ev),
    .tok_s3            (u_dp.dp_tok_s3),
    .tok_s4            (u_dp.dp_tok_s4),
    .half_s4           (u_dp.dp_half_s4),
    .cm_w_re_s5        (u_dp.u_cmul.cm_w_re_s5),
    .cm_w_im_s5        (u_dp.u_cmul.cm_w_im_s5),
    .cm_dc_s6          (u_dp.u_cmul.cm_dc_s6),
    .cm_cd_s6          (u_dp.u_cmul.cm_cd_s6),
    .bf_shift          (bf_shift),
    .fft_busy          (fft_busy),
    .fft_done          (fft_done),
    .fft_pass_done     (fft_pass_done),
    .fft_rep_start     (fft_rep_start),
    .fft_code_start    (fft_code_start),
    .fft_code_wr_en    (fft_code_wr_en),
    .fft_code_exp_valid(fft_code_exp_valid),
    .fft_code_rd_en    (fft_code_rd_en),
    .fft_p20_start     (fft_p20_start),
    .fft_out_valid     (fft_out_valid),
    .fft_out_idx       (fft_out_idx)
);
