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
    input wire [63:0] loop_out_data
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

endmodule
