// =============================================================================
// ga_trk_corr_sva.sv : correlator handshake and entry order checks
// =============================================================================

module ga_trk_corr_sva #(
    parameter int CHANNELS    = 48,
    parameter int BLOCK_WORDS = 128
) (
    input logic            clk,
    input logic            rst_n,
    input logic            regs_enable,
    input logic            buf_blk_valid,
    input logic            buf_blk_half,
    input logic            buf_ovr,
    input logic            corr_rd_req,
    input logic [     7:0] corr_rd_addr,
    input logic            corr_busy,
    input logic            corr_ctl_req,
    input logic            corr_q_valid,
    input logic            loop_q_ready,
    input logic [     2:0] corr_q_type,
    input logic [     5:0] corr_q_chan,
    input logic            corr_ram_en,
    // internal
    input logic            drained,
    input logic            sum_valid,
    input logic [     5:0] sum_sign,
    input logic [6*24-1:0] acc_now,
    input logic [6*24-1:0] acc_new,
    input logic            slot_take,
    input logic            slot_load,
    input logic            carr_load,
    input logic            w1_valid,
    input logic            w2_valid
);

  localparam int HALF_WORDS = 128;
  localparam int ACC_W = 24;

  localparam logic [2:0] Q_INT = 3'd0;
  localparam logic [2:0] Q_START_DONE = 3'd1;
  localparam logic [2:0] Q_STOP_DONE = 3'd2;
  localparam logic [2:0] Q_LATE = 3'd3;
  localparam logic [2:0] Q_SNAP = 3'd4;
  localparam logic [2:0] Q_SET_DONE = 3'd5;

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  // Checks start with the first reset, and a clear may drop a held entry.
  logic sva_reset_seen = 1'b0;
  logic sva_rst_n;
  logic sva_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_reset_seen <= 1'b1;
    end
  end

  assign sva_rst_n = rst_n & sva_reset_seen;
  assign sva_clear = !regs_enable || buf_ovr;

  // ---------------------------------------------------------------------------
  // Block bookkeeping
  // ---------------------------------------------------------------------------
  logic                sva_half;
  logic [CHANNELS-1:0] sva_snapped;
  logic [CHANNELS-1:0] sva_closed;
  logic                sva_set_sent;
  logic                sva_any_sent;
  logic [         5:0] sva_last_chan;
  logic [         2:0] sva_last_type;

  wire                 sva_take = corr_q_valid && loop_q_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_half      <= 1'b0;
      sva_snapped   <= '0;
      sva_closed    <= '0;
      sva_set_sent  <= 1'b0;
      sva_any_sent  <= 1'b0;
      sva_last_chan <= '0;
      sva_last_type <= Q_INT;
    end else if (buf_blk_valid) begin
      sva_half     <= buf_blk_half;
      sva_snapped  <= '0;
      sva_closed   <= '0;
      sva_set_sent <= 1'b0;
      sva_any_sent <= 1'b0;
    end else if (sva_take) begin
      sva_any_sent  <= 1'b1;
      sva_last_chan <= corr_q_chan;
      sva_last_type <= corr_q_type;
      if (corr_q_type == Q_SNAP) begin
        sva_snapped[corr_q_chan] <= 1'b1;
      end
      if (corr_q_type == Q_SNAP || corr_q_type == Q_STOP_DONE || corr_q_type == Q_LATE) begin
        sva_closed[corr_q_chan] <= 1'b1;
      end
      if (corr_q_type == Q_SET_DONE) begin
        sva_set_sent <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue handshake
  // ---------------------------------------------------------------------------
  a_q_chan_range :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_q_valid |-> int'(corr_q_chan) < CHANNELS);

  a_q_only_busy :
  assert property (@(posedge clk) disable iff (!sva_rst_n) corr_q_valid |-> corr_busy);

  // ---------------------------------------------------------------------------
  // Entry order within a block
  // ---------------------------------------------------------------------------
  a_order_channels :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_take && corr_q_type != Q_SET_DONE && sva_any_sent |-> corr_q_chan >= sva_last_chan);

  a_order_set_last :
  assert property (@(posedge clk) disable iff (!sva_rst_n) sva_take |-> !sva_set_sent);

  a_one_snap :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_take && corr_q_type == Q_SNAP |-> !sva_snapped[corr_q_chan]);

  // SNAP, STOP_DONE and LATE close a channel for the rest of the block,
  // except that the SNAP may follow a STOP_DONE.
  a_order_closed :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_take && corr_q_type != Q_SET_DONE && sva_closed[corr_q_chan] |->
      corr_q_type == Q_SNAP && sva_last_type == Q_STOP_DONE && sva_last_chan == corr_q_chan);

  a_order_start_first :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_take && corr_q_type == Q_INT && sva_any_sent && sva_last_chan == corr_q_chan |->
      sva_last_type != Q_START_DONE);

  // ---------------------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------------------
  a_busy_rise :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      buf_blk_valid && !sva_clear |=> corr_busy);

  a_busy_cause :
  assert property (@(posedge clk) disable iff (!sva_rst_n) $rose(
      corr_busy
  ) |-> $past(
      buf_blk_valid
  ));

  a_busy_fall_empty :
  assert property (@(posedge clk) disable iff (!sva_rst_n) $fell(
      corr_busy
  ) && !$past(
      sva_clear
  ) |-> $past(
      !corr_q_valid || loop_q_ready
  ));

  a_busy_cleared :
  assert property (@(posedge clk) disable iff (!sva_rst_n) sva_clear |=> !corr_busy);

  // ---------------------------------------------------------------------------
  // Reads while busy
  // ---------------------------------------------------------------------------
  a_rd_busy :
  assert property (@(posedge clk) disable iff (!sva_rst_n) corr_rd_req |-> corr_busy);

  a_rd_half :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_rd_req |-> corr_rd_addr[7] == sva_half && int'(corr_rd_addr[6:0]) < BLOCK_WORDS);

  a_ctl_busy :
  assert property (@(posedge clk) disable iff (!sva_rst_n) corr_ctl_req |-> corr_busy);

  a_ram_busy :
  assert property (@(posedge clk) disable iff (!sva_rst_n) corr_ram_en |-> corr_busy);

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  // A saturating sum moves with the sign of its term and never wraps
  for (genvar a = 0; a < 6; a++) begin : g_acc
    wire signed [ACC_W-1:0] now_v = acc_now[ACC_W*a+:ACC_W];
    wire signed [ACC_W-1:0] new_v = acc_new[ACC_W*a+:ACC_W];

    a_acc_no_wrap :
    assert property (@(posedge clk) disable iff (!sva_rst_n)
        sum_valid |-> (sum_sign[a] ? new_v <= now_v : new_v >= now_v));
  end

  a_drained_known :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sum_valid |-> !drained || sva_clear);

  // ---------------------------------------------------------------------------
  // Slot constants
  // ---------------------------------------------------------------------------
  // The lane offsets and the spacing change only once the previous slot's
  // words have passed the stages that use them.
  a_take_lanes_free :
  assert property (@(posedge clk) disable iff (!sva_rst_n) slot_take |-> !w1_valid);

  a_load_lanes_free :
  assert property (@(posedge clk) disable iff (!sva_rst_n) slot_load |-> !w1_valid && !w2_valid);

  a_carr_load_free :
  assert property (@(posedge clk) disable iff (!sva_rst_n) carr_load |-> !w2_valid);

endmodule

bind ga_trk_corr ga_trk_corr_sva #(
    .CHANNELS   (CHANNELS),
    .BLOCK_WORDS(BLOCK_WORDS)
) u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs_enable  (regs_enable),
    .buf_blk_valid(buf_blk_valid),
    .buf_blk_half (buf_blk_half),
    .buf_ovr      (buf_ovr),
    .corr_rd_req  (corr_rd_req),
    .corr_rd_addr (corr_rd_addr),
    .corr_busy    (corr_busy),
    .corr_ctl_req (corr_ctl_req),
    .corr_q_valid (corr_q_valid),
    .loop_q_ready (loop_q_ready),
    .corr_q_type  (corr_q_type),
    .corr_q_chan  (corr_q_chan),
    .corr_ram_en  (corr_ram_en),
    .drained      (u_slot.drained),
    .sum_valid    (u_lanes.w4_valid),
    .sum_sign({
      u_lanes.w4_sum[5][10],
      u_lanes.w4_sum[4][10],
      u_lanes.w4_sum[3][10],
      u_lanes.w4_sum[2][10],
      u_lanes.w4_sum[1][10],
      u_lanes.w4_sum[0][10]
    }),
    .acc_now({
      u_lanes.acc_now[5],
      u_lanes.acc_now[4],
      u_lanes.acc_now[3],
      u_lanes.acc_now[2],
      u_lanes.acc_now[1],
      u_lanes.acc_now[0]
    }),
    .acc_new      (u_lanes.lane_int_data),
    .slot_take    (slot_go),
    .slot_load    (slot_go),
    .carr_load    (u_lanes.load_carr),
    .w1_valid     (u_lanes.w1_valid),
    .w2_valid     (u_lanes.w2_valid)
);
