// =============================================================================
// ga_trk_corr_queue.v : queue register towards the loop engine
// =============================================================================

module ga_trk_corr_queue (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         q_clear,
    input  wire [  5:0] q_chan,
    // integration
    input  wire         q_int_load,
    input  wire         q_int_cfg,
    input  wire [ 31:0] q_int_epoch,
    input  wire [143:0] q_int_data,
    // command result and snapshot
    input  wire         q_cmd_push,
    input  wire [  2:0] q_cmd_type,
    input  wire [  1:0] q_cmd_op,
    input  wire         q_snap_push,
    input  wire [ 31:0] q_snap_epoch,
    input  wire [169:0] q_snap_data,
    // set complete
    input  wire         q_set_req,
    output wire         q_set_load,
    output wire         q_free,
    // loop engine
    input  wire         loop_q_ready,
    output wire         corr_q_valid,
    output wire [  2:0] corr_q_type,
    output wire [  5:0] corr_q_chan,
    output wire         corr_q_cfg,
    output wire [ 31:0] corr_q_epoch,
    output wire [169:0] corr_q_data
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer INT_W = 6 * GA_TRK_ACC_W;

  // ---------------------------------------------------------------------------
  // Entry register
  // ---------------------------------------------------------------------------
  // Only INT and SNAP entries carry an epoch and data, an INT fills the low
  // 144 bits and a command entry the OP bits, so every other field keeps its
  // value.
  reg  [GA_TRK_QTYPE_W-1:0] out_type;
  reg  [ GA_TRK_CHAN_W-1:0] out_chan;
  reg                       out_cfg;
  reg  [GA_TRK_EPOCH_W-1:0] out_epoch;
  reg  [GA_TRK_QDATA_W-1:0] out_data;
  reg                       out_valid;

  wire                      out_free;

  assign out_free   = ~out_valid | loop_q_ready;
  assign q_set_load = q_set_req & out_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_type  <= GA_TRK_Q_INT;
      out_chan  <= {GA_TRK_CHAN_W{1'b0}};
      out_cfg   <= 1'b0;
      out_epoch <= {GA_TRK_EPOCH_W{1'b0}};
      out_data  <= {GA_TRK_QDATA_W{1'b0}};
    end else begin
      if (q_int_load) begin
        out_valid           <= 1'b1;
        out_type            <= GA_TRK_Q_INT;
        out_chan            <= q_chan;
        out_cfg             <= q_int_cfg;
        out_epoch           <= q_int_epoch;
        out_data[INT_W-1:0] <= q_int_data;
      end else if (q_cmd_push) begin
        out_valid                           <= 1'b1;
        out_type                            <= q_cmd_type;
        out_chan                            <= q_chan;
        out_cfg                             <= 1'b0;
        out_data[GA_TRK_QD_OP+:GA_TRK_OP_W] <= q_cmd_op;
      end else if (q_snap_push) begin
        out_valid <= 1'b1;
        out_type  <= GA_TRK_Q_SNAP;
        out_chan  <= q_chan;
        out_cfg   <= 1'b0;
        out_epoch <= q_snap_epoch;
        out_data  <= q_snap_data;
      end else if (q_set_load) begin
        out_valid <= 1'b1;
        out_type  <= GA_TRK_Q_SET_DONE;
        out_chan  <= {GA_TRK_CHAN_W{1'b0}};
        out_cfg   <= 1'b0;
      end else if (loop_q_ready) begin
        out_valid <= 1'b0;
      end
      if (q_clear) begin
        out_valid <= 1'b0;
      end
    end
  end

  assign q_free       = out_free;

  assign corr_q_valid = out_valid;
  assign corr_q_type  = out_type;
  assign corr_q_chan  = out_chan;
  assign corr_q_cfg   = out_cfg;
  assign corr_q_epoch = out_epoch;
  assign corr_q_data  = out_data;

endmodule
