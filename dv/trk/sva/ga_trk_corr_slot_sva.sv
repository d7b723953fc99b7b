// =============================================================================
// ga_trk_corr_slot_sva.sv : slot schedule and state RAM checks
// =============================================================================

module ga_trk_corr_slot_sva #(
    parameter int CHANNELS = 48
) (
    input logic                clk,
    input logic                rst_n,
    input logic                slot_clear,
    input logic [CHANNELS-1:0] loop_live,
    input logic                slot_done,
    input logic                corr_ctl_req,
    input logic [         7:0] corr_ctl_addr,
    input logic                loop_ctl_gnt,
    input logic [        24:0] slot_ctl_param,
    input logic                corr_ram_en,
    input logic                corr_ram_we,
    input logic [         7:0] corr_ram_addr,
    input logic                slot_go,
    input logic                slot_front_empty,
    input logic                slot_int_pend,
    input logic                slot_start_step,
    input logic                slot_cmd_push,
    input logic [         2:0] slot_cmd_type,
    input logic [         1:0] slot_cmd_op,
    input logic [         5:0] slot_chan,
    input logic                slot_snap_push,
    input logic                slot_snap_ready,
    input logic                slot_q_free,
    input logic [         2:0] slot_act,
    input logic [         2:0] lane_acc_wr_rows,
    input logic                lane_last_valid,
    input logic                drained,
    input logic                cmd_done
);

  localparam int STATE_ROWS = 5;
  localparam int SPARE_ROWS = 2;

  localparam logic [2:0] ACT_RUN = 3'd2;
  localparam logic [2:0] ACT_START = 3'd3;

  localparam logic [2:0] Q_START_DONE = 3'd1;
  localparam logic [2:0] Q_STOP_DONE = 3'd2;
  localparam logic [2:0] Q_LATE = 3'd3;
  localparam logic [1:0] OP_NONE = 2'd0;
  localparam logic [1:0] OP_START = 2'd1;
  localparam logic [1:0] OP_STOP = 2'd2;
  localparam int PARAM_OP = 23;

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  logic sva_reset_seen = 1'b0;
  logic sva_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_reset_seen <= 1'b1;
    end
  end

  assign sva_rst_n = rst_n & sva_reset_seen;

  // ---------------------------------------------------------------------------
  // Control and state rows
  // ---------------------------------------------------------------------------
  a_ctl_addr :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_ctl_req |-> int'(corr_ctl_addr[7:2]) < CHANNELS && corr_ctl_addr[1:0] != 2'd3);

  // A refused row 0 request is withdrawn once its channel is no longer live.
  a_ctl_retry :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_ctl_req && !loop_ctl_gnt && !slot_clear |=>
      corr_ctl_req && $stable(
      corr_ctl_addr
  ) || slot_clear || ($past(
      corr_ctl_addr[1:0]
  ) == 2'd0 && !loop_live[$past(
      corr_ctl_addr[7:2]
  )]));

  a_ctl_row0_live :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_ctl_req && corr_ctl_addr[1:0] == 2'd0 |-> loop_live[corr_ctl_addr[7:2]]);

  // Rows 1 and 2 follow a row 0 grant in the next two cycles, because the
  // correlator wins the port whenever its channel is not pending.
  wire sva_ctl_fire = corr_ctl_req && loop_ctl_gnt && !slot_clear;

  a_ctl_rows_together :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_ctl_fire && corr_ctl_addr[1:0] != 2'd2 |=>
      slot_clear || (sva_ctl_fire && corr_ctl_addr == $past(corr_ctl_addr) + 8'd1));

  a_ctl_rows_in_order :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_ctl_fire && corr_ctl_addr[1:0] != 2'd0 |->
      $past(sva_ctl_fire) && ($past(corr_ctl_addr) == corr_ctl_addr - 8'd1));

  // ---------------------------------------------------------------------------
  // Slot of a stopped channel
  // ---------------------------------------------------------------------------
  // A row 0 request that is refused and then withdrawn ends the slot. Its
  // channel has no row read, no state row access and no entry until the
  // block is done.
  logic       sva_row0_wait;
  logic [5:0] sva_row0_chan;
  logic       sva_stopped;
  logic [5:0] sva_stopped_chan;

  wire sva_slot_stop = sva_row0_wait && !corr_ctl_req && !slot_clear;
  wire sva_quiet = sva_slot_stop || sva_stopped;
  wire [5:0] sva_quiet_chan = sva_slot_stop ? sva_row0_chan : sva_stopped_chan;
  wire [7:0] sva_quiet_base = 8'(5 * int'(sva_quiet_chan));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_row0_wait    <= 1'b0;
      sva_row0_chan    <= 6'd0;
      sva_stopped      <= 1'b0;
      sva_stopped_chan <= 6'd0;
    end else begin
      sva_row0_wait <= corr_ctl_req && !loop_ctl_gnt && (corr_ctl_addr[1:0] == 2'd0) && !slot_clear;
      sva_row0_chan <= corr_ctl_addr[7:2];
      if (slot_clear || slot_done) begin
        sva_stopped <= 1'b0;
      end else if (sva_slot_stop) begin
        sva_stopped      <= 1'b1;
        sva_stopped_chan <= sva_row0_chan;
      end
    end
  end

  a_slot_stopped_not_live :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_slot_stop |-> !loop_live[sva_row0_chan]);

  a_slot_stopped_quiet :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_quiet |->
      !(corr_ctl_req && corr_ctl_addr[7:2] == sva_quiet_chan) &&
      !(corr_ram_en && corr_ram_addr >= sva_quiet_base && corr_ram_addr < sva_quiet_base + 8'd5) &&
      !((slot_cmd_push || slot_snap_push) && slot_chan == sva_quiet_chan));

  a_ram_we_en :
  assert property (@(posedge clk) disable iff (!sva_rst_n) corr_ram_we |-> corr_ram_en);

  a_ram_addr :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_ram_en |-> int'(corr_ram_addr) < STATE_ROWS * CHANNELS + SPARE_ROWS);

  // The spare rows are written during the words of a slot and read after
  // them.
  a_spare_write :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_ram_we && int'(corr_ram_addr) >= STATE_ROWS * CHANNELS |-> !slot_front_empty);

  a_spare_read :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_ram_en && !corr_ram_we && int'(corr_ram_addr) >= STATE_ROWS * CHANNELS |->
      slot_front_empty);

  // Only a running or starting channel has its state written back, and only
  // once its words are through the front.
  a_ram_write_slot :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_ram_we && int'(corr_ram_addr) < STATE_ROWS * CHANNELS |->
      (slot_act == ACT_RUN || slot_act == ACT_START) && slot_front_empty);

  a_acc_rows_onehot :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      lane_acc_wr_rows != 3'b111 |-> $onehot0(lane_acc_wr_rows));

  // ---------------------------------------------------------------------------
  // Slot start
  // ---------------------------------------------------------------------------
  a_go_empty :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      slot_go |-> slot_front_empty && !slot_int_pend);

  a_go_act :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      slot_go |-> slot_act inside {3'd2, 3'd3, 3'd4});

  a_step_start :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      slot_start_step |-> slot_act == ACT_START);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  a_push_one :
  assert property (@(posedge clk) disable iff (!sva_rst_n) !(slot_cmd_push && slot_snap_push));

  a_push_free :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      slot_cmd_push || slot_snap_push |-> slot_q_free && !slot_int_pend);

  a_snap_ready :
  assert property (@(posedge clk) disable iff (!sva_rst_n) slot_snap_push |-> slot_snap_ready);

  a_snap_after_cmd :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      slot_snap_push && slot_act != ACT_RUN |-> cmd_done);

  a_drained_once :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      lane_last_valid && !slot_clear |-> !drained);

  // ---------------------------------------------------------------------------
  // Command entries
  // ---------------------------------------------------------------------------
  // slot_ctl_param carries bits 32 to 56 of a control row in the cycle after
  // its read is granted, and row 1 holds the OP at bit 55.
  logic       sva_op_read;
  logic [1:0] sva_op;
  logic [5:0] sva_op_chan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_op_read <= 1'b0;
      sva_op      <= OP_NONE;
      sva_op_chan <= 6'd0;
    end else begin
      sva_op_read <= corr_ctl_req && loop_ctl_gnt && (corr_ctl_addr[1:0] == 2'd1) && !slot_clear;
      if (corr_ctl_req && loop_ctl_gnt && (corr_ctl_addr[1:0] == 2'd1)) begin
        sva_op_chan <= corr_ctl_addr[7:2];
      end
      if (sva_op_read) begin
        sva_op <= slot_ctl_param[PARAM_OP+:2];
      end
    end
  end

  a_cmd_op_read :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      slot_cmd_push |-> slot_cmd_op == sva_op && slot_chan == sva_op_chan);

  a_cmd_type_op :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      slot_cmd_push |->
      (slot_cmd_type == Q_START_DONE && slot_cmd_op == OP_START) ||
      (slot_cmd_type == Q_STOP_DONE && slot_cmd_op == OP_STOP) ||
      (slot_cmd_type == Q_LATE && slot_cmd_op != OP_NONE));

endmodule

bind ga_trk_corr_slot ga_trk_corr_slot_sva #(
    .CHANNELS(CHANNELS)
) u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .slot_clear      (slot_clear),
    .loop_live       (loop_live),
    .slot_done       (slot_done),
    .corr_ctl_req    (corr_ctl_req),
    .corr_ctl_addr   (corr_ctl_addr),
    .loop_ctl_gnt    (loop_ctl_gnt),
    .slot_ctl_param  (slot_ctl_param),
    .corr_ram_en     (corr_ram_en),
    .corr_ram_we     (corr_ram_we),
    .corr_ram_addr   (corr_ram_addr),
    .slot_go         (slot_go),
    .slot_front_empty(slot_front_empty),
    .slot_int_pend   (slot_int_pend),
    .slot_start_step (slot_start_step),
    .slot_cmd_push   (slot_cmd_push),
    .slot_cmd_type   (slot_cmd_type),
    .slot_cmd_op     (slot_cmd_op),
    .slot_chan       (chan),
    .slot_snap_push  (slot_snap_push),
    .slot_snap_ready (slot_snap_ready),
    .slot_q_free     (slot_q_free),
    .slot_act        (slot_act),
    .lane_acc_wr_rows(lane_acc_wr_rows),
    .lane_last_valid (lane_last_valid),
    .drained         (drained),
    .cmd_done        (cmd_done)
);
