// =============================================================================
// update_rule_prop.sv : interlock of one channel's control rows
// =============================================================================

module update_rule_prop (
    input wire        clk,
    input wire        rst_n,
    input wire [ 5:0] track_chan,
    input wire        regs_enable,
    input wire        corr_q_valid,
    input wire        loop_q_ready,
    input wire [ 2:0] corr_q_type,
    input wire [ 5:0] corr_q_chan,
    input wire        loop_busy,
    input wire        corr_ctl_req,
    input wire [ 7:0] corr_ctl_addr,
    input wire        loop_ctl_gnt,
    input wire        loop_ctl_ram_en,
    input wire        loop_ctl_ram_we,
    input wire [ 7:0] loop_ctl_ram_addr,
    input wire        loop_out_valid,
    input wire        regs_out_ready,
    input wire [ 1:0] loop_out_type,
    input wire [63:0] loop_out_data,
    input wire [ 5:0] regs_cmd_chan,
    input wire        cmd_start,
    input wire        eng_idle
);

  // verilog_format: off
  localparam [2:0] Q_INT    = 3'd0;
  localparam [1:0] O_REPORT = 2'd0;
  localparam [2:0] ST_LOST  = 3'd4;
  localparam integer RPT_PROMPT = 52;
  localparam integer RPT_STATE  = 53;
  localparam integer RPT_CHAN   = 58;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  // Flops are random before the first reset in simulation.
  reg reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= reset_seen;
  end

  wire check = rst_n && reset_seen;

  // ---------------------------------------------------------------------------
  // Integration of the tracked channel
  // ---------------------------------------------------------------------------
  // An INT of the channel is pending while it is offered, and from its
  // handover to the end of its update (loop_busy). A handover while the
  // engine is not busy drops the entry, which then writes no row.
  wire offered = corr_q_valid && (corr_q_type == Q_INT) && (corr_q_chan == track_chan);
  wire take_update = offered && loop_q_ready && regs_enable && loop_busy;
  wire read_grant = corr_ctl_req && loop_ctl_gnt && (corr_ctl_addr[7:2] == track_chan);
  wire words_write = loop_ctl_ram_en && loop_ctl_ram_we &&
      (loop_ctl_ram_addr == {track_chan, 2'd0});
  wire report_taken = loop_out_valid && regs_out_ready && (loop_out_type == O_REPORT) &&
      loop_out_data[RPT_PROMPT] && (loop_out_data[RPT_CHAN+:6] == track_chan);
  wire report_lost = (loop_out_data[RPT_STATE+:3] == ST_LOST);

  reg held_q;
  reg reported_q;
  reg written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= 1'b0;
      reported_q <= 1'b0;
      written_q  <= 1'b0;
    end else if (!regs_enable) begin
      held_q     <= 1'b0;
      reported_q <= 1'b0;
      written_q  <= 1'b0;
    end else begin
      held_q <= take_update || (held_q && loop_busy);

      if (take_update) reported_q <= 1'b1;
      else if (report_taken) reported_q <= 1'b0;

      if (take_update) written_q <= 1'b0;
      else if (words_write && (held_q || reported_q)) written_q <= 1'b1;
    end
  end

  wire pending = offered || (held_q && loop_busy);

  // ---------------------------------------------------------------------------
  // Commands of the tracked channel
  // ---------------------------------------------------------------------------
  // A command is under way from its take until the engine is idle again, and
  // writes its rows only then. A slot is open from the grant of row 0 for
  // as long as rows 1 and 2 are asked for, up to the grant of row 2.
  wire take = cmd_start && (regs_cmd_chan == track_chan);
  wire rows_open = corr_ctl_req && (corr_ctl_addr[7:2] == track_chan) &&
      (corr_ctl_addr[1:0] != 2'd0);
  wire row0_grant = read_grant && (corr_ctl_addr[1:0] == 2'd0);
  wire row2_grant = read_grant && (corr_ctl_addr[1:0] == 2'd2);

  reg cmd_run_q;
  reg slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_run_q <= 1'b0;
      slot_q    <= 1'b0;
    end else if (!regs_enable) begin
      cmd_run_q <= 1'b0;
      slot_q    <= 1'b0;
    end else begin
      if (take) cmd_run_q <= 1'b1;
      else if (eng_idle) cmd_run_q <= 1'b0;

      slot_q <= row0_grant || (slot_q && rows_open && !row2_grant);
    end
  end

  wire cmd_busy = cmd_run_q && !eng_idle;
  wire slot_open = row0_grant || (slot_q && rows_open);

  // ---------------------------------------------------------------------------
  // Update rule
  // ---------------------------------------------------------------------------
  // The report of an update follows its row writes, so a report that leaves
  // the channel running shows that the new words are in the rows before the
  // interlock lets the correlator read them.
  always @(posedge clk) begin
    if (check) begin
      update_no_read : assert (!(read_grant && pending));
      update_words_written : assert (!(report_taken && !report_lost) || written_q);
      update_report_owed : assert (!report_taken || reported_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Rows as one against commands
  // ---------------------------------------------------------------------------
  // No command of the channel is taken while its row 1 or 2 is asked for,
  // no row of it is granted in the cycle of a take, and no command of it is
  // under way between the row 0 and row 2 grants of a slot.
  always @(posedge clk) begin
    if (check) begin
      cmd_rows_closed : assert (!(take && rows_open));
      cmd_no_read : assert (!(take && read_grant));
      cmd_slot_clear : assert (!(slot_open && (take || cmd_busy)));
    end
  end

endmodule
