// =============================================================================
// ga_trk_loop_disc.v : prompt angle and early-late discriminator
// =============================================================================

module ga_trk_loop_disc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        disc_clear,
    input  wire        micro_int,
    input  wire [ 6:0] eng_step,
    input  wire        cordic_start,
    input  wire        div_start,
    input  wire [23:0] head_ie,
    input  wire [23:0] head_qe,
    input  wire [23:0] head_ip,
    input  wire [23:0] head_qp,
    input  wire [23:0] head_il,
    input  wire [23:0] head_ql,
    output wire [15:0] cordic_theta,
    output wire        cordic_done,
    output wire [15:0] div_quot,
    output wire        div_done
);

  `include "ga_trk_defs.vh"

  localparam integer ACC_W = GA_TRK_ACC_W;

  function [ACC_W-1:0] abs24;
    input [ACC_W-1:0] value;
    begin
      abs24 = value[ACC_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Magnitudes
  // ---------------------------------------------------------------------------
  // The early pair goes through at step 0 and the late pair at step 1.
  wire             mag_late = (eng_step == 7'd1);
  wire [ACC_W-1:0] mag_i = mag_late ? head_il : head_ie;
  wire [ACC_W-1:0] mag_q = mag_late ? head_ql : head_qe;

  reg  [ACC_W-1:0] mag_abs_i_q;
  reg  [ACC_W-1:0] mag_abs_q_q;
  reg  [ACC_W+1:0] mag_sum_q;
  reg  [ACC_W-2:0] mag_e_q;
  reg  [ACC_W-2:0] mag_l_q;

  wire             mag_i_hi = (mag_abs_i_q >= mag_abs_q_q);
  wire [ACC_W-1:0] mag_hi = mag_i_hi ? mag_abs_i_q : mag_abs_q_q;
  wire [ACC_W-1:0] mag_lo = mag_i_hi ? mag_abs_q_q : mag_abs_i_q;
  wire [ACC_W+5:0] mag_prod = {mag_sum_q, 4'b0000} - {4'b0000, mag_sum_q};

  always @(posedge clk) begin
    mag_abs_i_q <= abs24(mag_i);
    mag_abs_q_q <= abs24(mag_q);
    mag_sum_q   <= {mag_hi, 1'b0} + {1'b0, mag_lo};
    if (micro_int && eng_step == 7'd2) mag_e_q <= mag_prod[6+:ACC_W-1];
    if (micro_int && eng_step == 7'd3) mag_l_q <= mag_prod[6+:ACC_W-1];
  end

  wire [ACC_W-1:0] dll_num = {1'b0, mag_e_q} - {1'b0, mag_l_q};
  wire [ACC_W-1:0] dll_den = {1'b0, mag_e_q} + {1'b0, mag_l_q};

  // ---------------------------------------------------------------------------
  // CORDIC and divider
  // ---------------------------------------------------------------------------
  ga_trk_loop_cordic u_cordic (
      .clk         (clk),
      .rst_n       (rst_n),
      .cordic_clear(disc_clear),
      .cordic_start(cordic_start),
      .cordic_ip   (head_ip),
      .cordic_qp   (head_qp),
      .cordic_theta(cordic_theta),
      .cordic_done (cordic_done)
  );

  ga_trk_loop_div u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .div_clear(disc_clear),
      .div_start(div_start),
      .div_num  (dll_num),
      .div_den  (dll_den),
      .div_quot (div_quot),
      .div_done (div_done)
  );

  wire disc_unused = ^{mag_prod[ACC_W+5], mag_prod[5:0]};

endmodule
