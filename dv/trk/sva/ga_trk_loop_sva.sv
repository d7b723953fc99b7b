// =============================================================================
// ga_trk_loop_sva.sv : loop engine handshake, interlock and status checks
// =============================================================================

module ga_trk_loop_sva #(
    parameter int CHANNELS = 48
) (
    input logic                clk,
    input logic                rst_n,
    input logic                regs_enable,
    input logic                buf_ovr,
    input logic                corr_q_valid,
    input logic                loop_q_ready,
    input logic [         2:0] corr_q_type,
    input logic [         5:0] corr_q_chan,
    input logic                corr_q_cfg,
    input logic [        31:0] corr_q_epoch,
    input logic [       169:0] corr_q_data,
    input logic [CHANNELS-1:0] loop_live,
    input logic                corr_ctl_req,
    input logic [         7:0] corr_ctl_addr,
    input logic                loop_ctl_gnt,
    input logic                regs_cmd_valid,
    input logic                loop_cmd_ready,
    input logic [         1:0] regs_cmd_op,
    input logic [         5:0] regs_cmd_chan,
    input logic                loop_err_valid,
    input logic [         1:0] loop_err_code,
    input logic                loop_out_valid,
    input logic                regs_out_ready,
    input logic [         1:0] loop_out_type,
    input logic [         5:0] loop_out_chan,
    input logic [         1:0] loop_out_row,
    input logic [        63:0] loop_out_data,
    input logic [         5:0] regs_st_chan,
    input logic [         8:0] loop_st_data,
    input logic                loop_busy,
    input logic                loop_ctl_ram_en,
    input logic                loop_ctl_ram_we,
    input logic [         7:0] loop_ctl_ram_addr,
    input logic                loop_st_ram_en,
    input logic                loop_st_ram_we,
    input logic [         7:0] loop_st_ram_addr,
    // internal
    input logic                cmd_start,
    input logic                eng_idle,
    input logic [         5:0] eng_chan,
    input logic                seq_go,
    input logic                ovr_req,
    input logic                st_we
);

  localparam int BUSY_MAX = 128;
  localparam int CMD_MAX = 200;
  localparam logic [7:0] CF_FIRST = 8'd192;
  localparam logic [7:0] CF_LAST = 8'd223;
  localparam logic [2:0] Q_INT = 3'd0;
  localparam logic [2:0] Q_LATE = 3'd3;
  localparam logic [1:0] O_REPORT = 2'd0;
  localparam logic [1:0] O_SET_DONE = 2'd2;

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  // State before the first reset is random in simulation, so the checks
  // start with the first reset rather than at time zero.
  logic sva_reset_seen = 1'b0;
  logic sva_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_reset_seen <= 1'b1;
    end
  end

  assign sva_rst_n = rst_n & sva_reset_seen;

  // ---------------------------------------------------------------------------
  // Shadow of pending entries and commands
  // ---------------------------------------------------------------------------
  // The engine works on the offered entry in place, so an entry that writes
  // control rows is pending while it is offered. A command is pending from
  // the cycle after the engine starts it until the engine is idle again, so a
  // refused command is never pending. An INT taken while the engine is busy with it
  // stays pending the same way.
  logic              sva_cmd_pend;
  logic        [5:0] sva_cmd_chan;
  logic              sva_int_pend;
  logic        [5:0] sva_int_chan;
  logic              sva_halted;
  int unsigned       sva_busy_run;
  int unsigned       sva_cmd_wait;

  wire               sva_take = corr_q_valid && loop_q_ready;
  wire               sva_cmd_take = cmd_start && regs_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_cmd_pend <= 1'b0;
      sva_cmd_chan <= '0;
      sva_int_pend <= 1'b0;
      sva_int_chan <= '0;
      sva_halted   <= 1'b0;
      sva_busy_run <= 0;
      sva_cmd_wait <= 0;
    end else begin
      if (!regs_enable) begin
        sva_cmd_pend <= 1'b0;
      end else if (sva_cmd_take) begin
        sva_cmd_pend <= 1'b1;
        sva_cmd_chan <= regs_cmd_chan;
      end else if (eng_idle) begin
        sva_cmd_pend <= 1'b0;
      end

      if (!regs_enable) begin
        sva_int_pend <= 1'b0;
      end else if (sva_take && corr_q_type == Q_INT && !eng_idle) begin
        sva_int_pend <= 1'b1;
        sva_int_chan <= corr_q_chan;
      end else if (eng_idle) begin
        sva_int_pend <= 1'b0;
      end

      if (!regs_enable) begin
        sva_halted <= 1'b0;
      end else if (buf_ovr) begin
        sva_halted <= 1'b1;
      end

      sva_busy_run <= loop_busy ? sva_busy_run + 1 : 0;
      sva_cmd_wait <= (regs_cmd_valid && !loop_cmd_ready) ? sva_cmd_wait + 1 : 0;
    end
  end

  function automatic logic sva_pending(logic [5:0] chan);
    return (int'(chan) < CHANNELS) &&
        ((corr_q_valid && corr_q_type <= Q_LATE && corr_q_chan == chan) ||
         (sva_cmd_pend && !eng_idle && sva_cmd_chan == chan) ||
         (sva_int_pend && !eng_idle && sva_int_chan == chan));
  endfunction

  wire [5:0] sva_corr_chan = corr_ctl_addr[7:2];
  wire [5:0] sva_wr_chan = loop_ctl_ram_addr[7:2];
  wire sva_corr_pend = sva_pending(sva_corr_chan);
  wire sva_wr_pend = sva_pending(sva_wr_chan);
  wire sva_st_row = loop_st_ram_addr < CF_FIRST;
  wire sva_st_coef = (loop_st_ram_addr >= CF_FIRST) && (loop_st_ram_addr <= CF_LAST);

  // ---------------------------------------------------------------------------
  // Interlock and control RAM port
  // ---------------------------------------------------------------------------
  a_gnt_req :
  assert property (@(posedge clk) disable iff (!sva_rst_n) !loop_ctl_gnt || corr_ctl_req);

  a_gnt_not_pending :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(corr_ctl_req && loop_ctl_gnt) || !sva_corr_pend);

  a_gnt_owns_port :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(corr_ctl_req && loop_ctl_gnt) ||
      (loop_ctl_ram_en && !loop_ctl_ram_we && loop_ctl_ram_addr == corr_ctl_addr));

  // Control rows change only while their channel is held from the correlator.
  a_ctl_write_pending :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(loop_ctl_ram_en && loop_ctl_ram_we) || sva_wr_pend);

  a_ctl_write_chan :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(loop_ctl_ram_en && loop_ctl_ram_we) || (sva_wr_chan == eng_chan));

  a_ctl_row3_unused :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(loop_ctl_ram_en && loop_ctl_ram_we) || (loop_ctl_ram_addr[1:0] != 2'd3));

  // The loop state RAM holds channel rows and, from row 192, the
  // coefficient rows, and nothing else.
  a_st_ram_chan :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(loop_st_ram_en && sva_st_row) || (loop_st_ram_addr[7:2] == eng_chan));

  a_st_ram_range :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !loop_st_ram_en || sva_st_coef || (int'(loop_st_ram_addr[7:2]) < CHANNELS));

  a_st_write_busy :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(loop_st_ram_en && loop_st_ram_we && sva_st_row) || !eng_idle);

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  // An overrun or a bank clear withdraws the offered entry.
  a_queue_held :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_q_valid && !loop_q_ready && regs_enable && !buf_ovr |=> !regs_enable ||
      (corr_q_valid && $stable(
      corr_q_type
  ) && $stable(
      corr_q_chan
  ) && $stable(
      corr_q_cfg
  ) && $stable(
      corr_q_epoch
  ) && $stable(
      corr_q_data
  )));

  // ---------------------------------------------------------------------------
  // Commands and update budget
  // ---------------------------------------------------------------------------
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      regs_cmd_valid && !loop_cmd_ready && regs_enable |=> !regs_enable ||
      (regs_cmd_valid && $stable(
      regs_cmd_op
  ) && $stable(
      regs_cmd_chan
  )));

  a_cmd_taken :
  assert property (@(posedge clk) disable iff (!sva_rst_n) sva_cmd_wait <= CMD_MAX);

  // A command is taken when the engine starts it, or at the end of the
  // command it is carrying out.
  a_cmd_ready_idle :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(loop_cmd_ready && regs_enable) || cmd_start || (sva_cmd_pend && !eng_idle));

  a_cmd_start_valid :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !cmd_start || (regs_cmd_valid && eng_idle));

  a_update_budget :
  assert property (@(posedge clk) disable iff (!sva_rst_n) sva_busy_run <= BUSY_MAX);

  a_busy_not_idle :
  assert property (@(posedge clk) disable iff (!sva_rst_n) !loop_busy || !eng_idle);

  a_err_code :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !loop_err_valid || (loop_err_code != 2'd0));

  // ---------------------------------------------------------------------------
  // Control rows read as one against commands
  // ---------------------------------------------------------------------------
  // A slot is granted rows 0, 1 and 2 of its channel in turn. No command of
  // that channel is taken in the cycle of a row grant or while row 1 or 2 is
  // asked for. The idle engine then holds the command and does nothing else,
  // so the command is still taken ahead of the next entry.
  function automatic logic sva_rows_open(logic [5:0] chan);
    return corr_ctl_req && (corr_ctl_addr[1:0] != 2'd0) && (corr_ctl_addr[7:2] == chan);
  endfunction

  wire sva_cmd_ask = regs_enable && regs_cmd_valid && eng_idle && seq_go && !ovr_req;
  wire sva_cmd_held = sva_cmd_ask && sva_rows_open(regs_cmd_chan);

  a_cmd_take_rows_closed :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !cmd_start || !sva_rows_open(regs_cmd_chan));

  a_gnt_not_cmd_take :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(corr_ctl_req && loop_ctl_gnt && cmd_start) || (corr_ctl_addr[7:2] != regs_cmd_chan));

  a_cmd_take_asked :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(sva_cmd_ask && !sva_rows_open(regs_cmd_chan)) || cmd_start);

  a_held_cmd_quiet :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_cmd_held |-> !st_we && !loop_out_valid && !(loop_ctl_ram_en && loop_ctl_ram_we) &&
      !(loop_st_ram_en && loop_st_ram_we && sva_st_row) && (!loop_q_ready || sva_halted));

  a_held_cmd_idle :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_cmd_held |=> !regs_enable || (eng_idle && !loop_err_valid));

  // ---------------------------------------------------------------------------
  // Output stream
  // ---------------------------------------------------------------------------
  a_out_held :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      loop_out_valid && !regs_out_ready && regs_enable |=> !regs_enable ||
      (loop_out_valid && $stable(
      loop_out_type
  ) && $stable(
      loop_out_chan
  ) && $stable(
      loop_out_row
  ) && $stable(
      loop_out_data
  )));

  a_out_type :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !loop_out_valid || (loop_out_type <= O_SET_DONE));

  // A report carries its channel in both places, a legal state and reason,
  // and a state report has no epoch or sums.
  a_report_fields :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(loop_out_valid && loop_out_type == O_REPORT) ||
      ((loop_out_data[63:58] == loop_out_chan) && (int'(loop_out_chan) < CHANNELS) &&
       (loop_out_data[55:53] <= 3'd4) &&
       (loop_out_data[52] || (loop_out_data[50:0] == '0))));

  a_report_prompt_running :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(loop_out_valid && loop_out_type == O_REPORT && loop_out_data[52] &&
        !loop_out_data[51]) || (loop_out_data[55:53] inside {3'd2, 3'd3}));

  // ---------------------------------------------------------------------------
  // Channel status and live vector
  // ---------------------------------------------------------------------------
  wire [2:0] sva_st_state = loop_st_data[2:0];
  wire [1:0] sva_st_reason = loop_st_data[5:4];
  wire sva_st_live = sva_st_state inside {3'd1, 3'd2, 3'd3};

  a_status_legal :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      (int'(regs_st_chan) >= CHANNELS) ||
      ((sva_st_state <= 3'd4) && (loop_st_data[3] == 1'b0) && (loop_st_data[7:6] == 2'b00)));

  a_live_matches_state :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      (int'(regs_st_chan) >= CHANNELS) || (loop_live[regs_st_chan] == sva_st_live));

  a_outstanding_live :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      (int'(regs_st_chan) >= CHANNELS) || !loop_st_data[8] || sva_st_live);

  a_reason_stopped :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      (int'(regs_st_chan) >= CHANNELS) || (sva_st_reason == 2'd0) ||
      (sva_st_state inside {3'd0, 3'd4}));

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !regs_enable |=> (loop_live == '0) && !loop_out_valid && !loop_busy);

  // A halted bank takes and drops every entry while its engine is idle.
  a_overrun_halts :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(sva_halted && regs_enable && eng_idle) || loop_q_ready);

endmodule

bind ga_trk_loop ga_trk_loop_sva #(
    .CHANNELS(CHANNELS)
) u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_enable      (regs_enable),
    .buf_ovr          (buf_ovr),
    .corr_q_valid     (corr_q_valid),
    .loop_q_ready     (loop_q_ready),
    .corr_q_type      (corr_q_type),
    .corr_q_chan      (corr_q_chan),
    .corr_q_cfg       (corr_q_cfg),
    .corr_q_epoch     (corr_q_epoch),
    .corr_q_data      (corr_q_data),
    .loop_live        (loop_live),
    .corr_ctl_req     (corr_ctl_req),
    .corr_ctl_addr    (corr_ctl_addr),
    .loop_ctl_gnt     (loop_ctl_gnt),
    .regs_cmd_valid   (regs_cmd_valid),
    .loop_cmd_ready   (loop_cmd_ready),
    .regs_cmd_op      (regs_cmd_op),
    .regs_cmd_chan    (regs_cmd_chan),
    .loop_err_valid   (loop_err_valid),
    .loop_err_code    (loop_err_code),
    .loop_out_valid   (loop_out_valid),
    .regs_out_ready   (regs_out_ready),
    .loop_out_type    (loop_out_type),
    .loop_out_chan    (loop_out_chan),
    .loop_out_row     (loop_out_row),
    .loop_out_data    (loop_out_data),
    .regs_st_chan     (regs_st_chan),
    .loop_st_data     (loop_st_data),
    .loop_busy        (loop_busy),
    .loop_ctl_ram_en  (loop_ctl_ram_en),
    .loop_ctl_ram_we  (loop_ctl_ram_we),
    .loop_ctl_ram_addr(loop_ctl_ram_addr),
    .loop_st_ram_en   (loop_st_ram_en),
    .loop_st_ram_we   (loop_st_ram_we),
    .loop_st_ram_addr (loop_st_ram_addr),
    .cmd_start        (cmd_start),
    .eng_idle         (eng_idle),
    .eng_chan         (eng_chan),
    .seq_go           (coef_ready),
    .ovr_req          (u_seq.ovr_req_q),
    .st_we            (st_we)
);
