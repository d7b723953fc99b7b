// =============================================================================
// ga_trk_regs_cmd_sva.sv : command check flags and refusal checks
// =============================================================================

module ga_trk_regs_cmd_sva #(
    parameter int CHANNELS = 48
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] pwdata,
    input logic        regs_write,
    input logic        regs_sel_cmd,
    input logic        regs_cmd_refuse,
    input logic        regs_cmd_valid,
    input logic        regs_enable,
    input logic        buf_halted,
    input logic        regs_op_bad_q,
    input logic        regs_op_start_q,
    input logic        regs_stage_bad_q,
    input logic        regs_start_bad_q,
    input logic [31:0] regs_stage_code_q,
    input logic [31:0] regs_stage_frac_q,
    input logic [ 2:0] regs_stage_len_q,
    input logic [ 4:0] regs_stage_bp_q
);

  // ---------------------------------------------------------------------------
  // Checks of the CMD write, from the interface datasheet
  // ---------------------------------------------------------------------------
  // verilog_format: off
  wire [1:0] sva_op        = pwdata[1:0];
  wire [5:0] sva_chan      = pwdata[13:8];
  wire       sva_cmd_write = regs_write && regs_sel_cmd;

  wire sva_op_bad    = sva_op == 2'd0 || int'(sva_chan) >= CHANNELS;
  wire sva_op_start  = sva_op == 2'd1;
  wire sva_stage_bad = regs_stage_len_q > 3'd5 || regs_stage_bp_q > 5'd19;
  wire sva_start_bad = regs_stage_code_q < 32'h0F00_0000 || regs_stage_code_q > 32'h1100_0000 ||
                       regs_stage_frac_q >= regs_stage_code_q;
  // verilog_format: on

  // The flags are registered one cycle ahead, so at the CMD write they must
  // equal the checks made on the bus and on the staged fields.
  a_flags_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_cmd_write |-> regs_op_bad_q == sva_op_bad && regs_op_start_q == sva_op_start &&
          regs_stage_bad_q == sva_stage_bad && regs_start_bad_q == sva_start_bad);

  a_refuse_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_cmd_write |-> regs_cmd_refuse == (regs_cmd_valid || !regs_enable || buf_halted ||
          sva_op_bad || sva_stage_bad || (sva_op_start && sva_start_bad)));

endmodule

bind ga_trk_regs ga_trk_regs_cmd_sva #(
    .CHANNELS(CHANNELS)
) u_cmd_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .pwdata           (pwdata),
    .regs_write       (regs_write),
    .regs_sel_cmd     (regs_sel_cmd),
    .regs_cmd_refuse  (regs_cmd_refuse),
    .regs_cmd_valid   (regs_cmd_valid),
    .regs_enable      (regs_enable),
    .buf_halted       (buf_halted),
    .regs_op_bad_q    (regs_op_bad_q),
    .regs_op_start_q  (regs_op_start_q),
    .regs_stage_bad_q (regs_stage_bad_q),
    .regs_start_bad_q (regs_start_bad_q),
    .regs_stage_code_q(regs_stage_code_q),
    .regs_stage_frac_q(regs_stage_frac_q),
    .regs_stage_len_q (regs_stage_len_q),
    .regs_stage_bp_q  (regs_stage_bp_q)
);
