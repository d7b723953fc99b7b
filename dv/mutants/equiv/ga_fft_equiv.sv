// =============================================================================
// ga_fft_equiv.sv : miter of ga_fft against a mutated copy
// =============================================================================

`define GA_SAME(name) (gold.name == gate.name)

module ga_fft_equiv (
    input wire        clk,
    input wire        seq_fft_start,
    input wire        seq_fft_code,
    input wire        seq_abort,
    input wire        seq_p20_grant,
    input wire        cap_rep_valid,
    input wire [15:0] cap_rep_a_re,
    input wire [15:0] cap_rep_a_im,
    input wire [15:0] cap_rep_b_re,
    input wire [15:0] cap_rep_b_im,
    input wire        code_smp_valid,
    input wire [ 1:0] code_smp,
    input wire [47:0] code_rd_data,
    input wire [ 6:0] code_exp,
    input wire [63:0] bank0_rdata,
    input wire [63:0] bank1_rdata,
    input wire [31:0] product
);

  // Reset in the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // ---------------------------------------------------------------------------
  // Product and mutated copy
  // ---------------------------------------------------------------------------
  // Both run at the product size from one reset with the same free inputs.
  // Outputs are left open here and compared by name below.
  ga_fft gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_fft_start (seq_fft_start),
      .seq_fft_code  (seq_fft_code),
      .seq_abort     (seq_abort),
      .seq_p20_grant (seq_p20_grant),
      .cap_rep_valid (cap_rep_valid),
      .cap_rep_a_re  (cap_rep_a_re),
      .cap_rep_a_im  (cap_rep_a_im),
      .cap_rep_b_re  (cap_rep_b_re),
      .cap_rep_b_im  (cap_rep_b_im),
      .code_smp_valid(code_smp_valid),
      .code_smp      (code_smp),
      .code_rd_data  (code_rd_data),
      .code_exp      (code_exp)
  );

  ga_fft_gate gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_fft_start (seq_fft_start),
      .seq_fft_code  (seq_fft_code),
      .seq_abort     (seq_abort),
      .seq_p20_grant (seq_p20_grant),
      .cap_rep_valid (cap_rep_valid),
      .cap_rep_a_re  (cap_rep_a_re),
      .cap_rep_a_im  (cap_rep_a_im),
      .cap_rep_b_re  (cap_rep_b_re),
      .cap_rep_b_im  (cap_rep_b_im),
      .code_smp_valid(code_smp_valid),
      .code_smp      (code_smp),
      .code_rd_data  (code_rd_data),
      .code_exp      (code_exp)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  wire same_outputs =
      `GA_SAME(fft_busy) && `GA_SAME(fft_done) && `GA_SAME(fft_pass_done) &&
      `GA_SAME(fft_pass_id) && `GA_SAME(fft_rep_start) && `GA_SAME(fft_code_start) &&
      `GA_SAME(fft_code_wr_en) && `GA_SAME(fft_code_wr_addr) && `GA_SAME(fft_code_wr_data) &&
      `GA_SAME(fft_code_exp_valid) && `GA_SAME(fft_code_exp) && `GA_SAME(fft_code_rd_en) &&
      `GA_SAME(fft_code_rd_addr) && `GA_SAME(fft_p20_start) && `GA_SAME(fft_cell_exp) &&
      `GA_SAME(fft_out_valid) && `GA_SAME(fft_out_idx) && `GA_SAME(fft_out_a_re) &&
      `GA_SAME(fft_out_a_im) && `GA_SAME(fft_out_b_re) && `GA_SAME(fft_out_b_im);

  // ---------------------------------------------------------------------------
  // Banks and multiplier
  // ---------------------------------------------------------------------------
  // Both are left out of the model. The copies take one free read word per
  // bank and one free product, and the assertion holds their requests and
  // operands equal. Real instances fed alike from one state would agree,
  // because their outputs are registered.
  wire same_requests =
      `GA_SAME(u_bank0.ram_en) && `GA_SAME(u_bank0.ram_we) &&
      `GA_SAME(u_bank0.ram_addr) && `GA_SAME(u_bank0.ram_wdata) &&
      `GA_SAME(u_bank1.ram_en) && `GA_SAME(u_bank1.ram_we) &&
      `GA_SAME(u_bank1.ram_addr) && `GA_SAME(u_bank1.ram_wdata);

  assign gold.u_bank0.ram_rdata_free = bank0_rdata;
  assign gold.u_bank1.ram_rdata_free = bank1_rdata;
  assign gate.u_bank0.ram_rdata_free = bank0_rdata;
  assign gate.u_bank1.ram_rdata_free = bank1_rdata;

  wire same_operands =
      `GA_SAME(u_dp.u_cmul.cm_code) && `GA_SAME(u_dp.u_cmul.cm_d_re_s5) &&
      `GA_SAME(u_dp.u_cmul.cm_d_im_s5) && `GA_SAME(u_dp.u_cmul.cm_w_re_s5) &&
      `GA_SAME(u_dp.u_cmul.cm_w_im_s5);

  assign gold.u_dp.u_cmul.cm_z_free = product;
  assign gate.u_dp.u_cmul.cm_z_free = product;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Every register outside the multiplier, so that equal state is inductive
  wire same_control =
      `GA_SAME(ctl_state) && `GA_SAME(ctl_code) && `GA_SAME(ctl_pass) &&
      `GA_SAME(ctl_exp) && `GA_SAME(ctl_rd_cnt) && `GA_SAME(ctl_rd_skip) &&
      `GA_SAME(ctl_tag_cnt) && `GA_SAME(ctl_ret_cnt) && `GA_SAME(md_load) &&
      `GA_SAME(md_fwd) && `GA_SAME(md_p10) && `GA_SAME(md_code11) &&
      `GA_SAME(md_p20) && `GA_SAME(md_pair_in) && `GA_SAME(md_pair_out) &&
      `GA_SAME(md_bank_wr) && `GA_SAME(md_rule) && `GA_SAME(md_pos) &&
      `GA_SAME(md_tw_shift) && `GA_SAME(rd_en_s0) && `GA_SAME(rd_bank_s0) &&
      `GA_SAME(rd_row_s0) && `GA_SAME(wr_en_s10) && `GA_SAME(wr_bank_s10) &&
      `GA_SAME(wr_row_s10) && `GA_SAME(ctl_done_s11) && `GA_SAME(ctl_pass_end) &&
      `GA_SAME(ctl_shift_s1) && `GA_SAME(ctl_shift_s2) && `GA_SAME(ctl_done) &&
      `GA_SAME(ctl_code_exp_vld) && `GA_SAME(ctl_rep_start) && `GA_SAME(ctl_code_start) &&
      `GA_SAME(ctl_p20_start) && `GA_SAME(ctl_cell_exp) && `GA_SAME(ctl_code_wr_en) &&
      `GA_SAME(ctl_code_wr_addr) && `GA_SAME(ctl_code_rd_en) && `GA_SAME(ctl_code_rd_addr) &&
      `GA_SAME(tw_k_s3);

  wire same_tokens =
      `GA_SAME(u_dp.rd_en_s1) && `GA_SAME(u_dp.rd_bank_s1) && `GA_SAME(u_dp.dp_tok_s2) &&
      `GA_SAME(u_dp.dp_tok_s3) && `GA_SAME(u_dp.dp_tok_s4) && `GA_SAME(u_dp.dp_tok_s5) &&
      `GA_SAME(u_dp.dp_tok_s6) && `GA_SAME(u_dp.dp_tok_s7) && `GA_SAME(u_dp.dp_tok_s8) &&
      `GA_SAME(u_dp.dp_tok_s9) && `GA_SAME(u_dp.dp_p10v_s5) && `GA_SAME(u_dp.dp_half_s3) &&
      `GA_SAME(u_dp.dp_half_s4) && `GA_SAME(u_dp.dp_half_s5) && `GA_SAME(u_dp.dp_half_s6) &&
      `GA_SAME(u_dp.dp_half_s7) && `GA_SAME(u_dp.dp_half_s8) && `GA_SAME(u_dp.dp_half_s9) &&
      `GA_SAME(u_dp.dp_swap_s3) && `GA_SAME(u_dp.dp_swap_s4) && `GA_SAME(u_dp.dp_swap_s5) &&
      `GA_SAME(u_dp.dp_swap_s6) && `GA_SAME(u_dp.dp_swap_s7) && `GA_SAME(u_dp.dp_swap_s8) &&
      `GA_SAME(u_dp.dp_swap_s9) && `GA_SAME(u_dp.dp_swap_s10) && `GA_SAME(u_dp.dp_pend_s10) &&
      `GA_SAME(u_dp.dp_out_s9);

  wire same_datapath =
      `GA_SAME(u_dp.dp_word_s2) && `GA_SAME(u_dp.dp_word_s3) && `GA_SAME(u_dp.dp_hold_s4) &&
      `GA_SAME(u_dp.dp_hi2_s4) && `GA_SAME(u_dp.dp_a_s5) && `GA_SAME(u_dp.dp_b_s5) &&
      `GA_SAME(u_dp.dp_x_s6) && `GA_SAME(u_dp.dp_cs_hi_s6) && `GA_SAME(u_dp.dp_x_s7) &&
      `GA_SAME(u_dp.dp_x_s8) && `GA_SAME(u_dp.dp_o0_s9) && `GA_SAME(u_dp.dp_o1_s9) &&
      `GA_SAME(u_dp.dp_lo0_s10) && `GA_SAME(u_dp.dp_lo1_s10) &&
      `GA_SAME(u_dp.dp_pend_hi_s10) && `GA_SAME(u_dp.dp_wr_s10) &&
      `GA_SAME(u_tw.tw_idx_s4) &&
      `GA_SAME(u_tw.tw_swap_s4) && `GA_SAME(u_tw.tw_quad_s4) && `GA_SAME(u_tw.tw_cos_s5) &&
      `GA_SAME(u_tw.tw_sin_s5) && `GA_SAME(u_tw.tw_swap_s5) && `GA_SAME(u_tw.tw_quad_s5) &&
      `GA_SAME(u_bfp.bf_acc) && `GA_SAME(u_bfp.bf_flags) && `GA_SAME(u_bfp.bf_shift_r);

  wire same_state = same_control && same_tokens && same_datapath;

  // ---------------------------------------------------------------------------
  // Proof
  // ---------------------------------------------------------------------------
  // Both copies start from one state, which reset then clears in part.
  always @(*) begin
    if (!rst_n) begin
      start_same : assume (same_state);
    end
  end

  always @(posedge clk) begin
    copies_agree : assert (same_outputs && same_requests && same_operands && same_state);
  end

endmodule

`undef GA_SAME
