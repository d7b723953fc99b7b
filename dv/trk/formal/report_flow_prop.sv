// =============================================================================
// report_flow_prop.sv : one report per integration, in order, or a drop
// =============================================================================

module report_flow_prop #(
    parameter integer CHANNELS   = 48,
    parameter integer FIFO_DEPTH = 64
) (
    input wire                clk,
    input wire                rst_n,
    input wire                regs_enable,
    input wire                buf_ovr,
    // queue
    input wire                corr_q_valid,
    input wire                loop_q_ready,
    input wire [         2:0] corr_q_type,
    input wire [         5:0] corr_q_chan,
    input wire [        31:0] corr_q_epoch,
    // loop engine
    input wire [CHANNELS-1:0] loop_live,
    input wire                loop_busy,
    input wire                eng_idle,
    input wire                loop_out_valid,
    input wire                regs_out_ready,
    input wire [         1:0] loop_out_type,
    input wire [        63:0] loop_out_data,
    // APB3
    input wire [        13:0] paddr,
    input wire                psel,
    input wire                penable,
    input wire                pwrite,
    input wire [        31:0] pwdata,
    input wire [        31:0] prdata,
    input wire                pready,
    // report RAM port
    input wire                regs_ram_en,
    input wire                regs_ram_we,
    input wire [         7:0] regs_ram_addr,
    input wire [        63:0] regs_ram_wdata
);

  // ---------------------------------------------------------------------------
  // Codes and sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer INDEX_W    = $clog2(FIFO_DEPTH);
  localparam integer COUNT_W    = INDEX_W + 1;
  localparam integer DROP_W     = 16;
  localparam integer EPOCH_W    = 19;
  localparam integer RPT_EPOCH  = 32;
  localparam integer RPT_CHANGE = 51;
  localparam integer RPT_PROMPT = 52;
  localparam integer RPT_CHAN   = 58;

  localparam [COUNT_W-1:0] FULL     = FIFO_DEPTH;
  localparam [DROP_W-1:0]  DROP_MAX = {DROP_W{1'b1}};
  localparam [7:0]         MEAS_ROW = 8'd64;

  localparam [2:0]  Q_INT          = 3'd0;
  localparam [1:0]  O_REPORT       = 2'd0;
  localparam [13:0] R_DROP_COUNT   = 14'h02C;
  localparam [13:0] R_RPT_HI       = 14'h034;
  localparam [13:0] R_RPT_EN_LO    = 14'h038;
  localparam [13:0] R_RPT_EN_HI    = 14'h03C;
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

  wire               check = rst_n && reset_seen;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  wire               write_done = psel && penable && pready && pwrite;
  wire               read_done = psel && penable && pready && !pwrite;
  wire               take = corr_q_valid && loop_q_ready && regs_enable && (corr_q_type == Q_INT);
  wire               take_update = take && loop_busy;
  wire               take_drop = take && !loop_busy;
  wire [        5:0] report_chan = loop_out_data[RPT_CHAN+:6];
  wire [EPOCH_W-1:0] report_epoch = loop_out_data[RPT_EPOCH+:EPOCH_W];
  wire               report = loop_out_valid && regs_out_ready && (loop_out_type == O_REPORT);
  wire               prompt = report && loop_out_data[RPT_PROMPT];
  wire               fifo_write = regs_ram_en && regs_ram_we && (regs_ram_addr < MEAS_ROW);

  // ---------------------------------------------------------------------------
  // Report enables and FIFO, rebuilt from the APB and the loop output
  // ---------------------------------------------------------------------------
  reg  [       63:0] enable_q;
  reg  [COUNT_W-1:0] count_q;
  reg  [INDEX_W-1:0] tail_q;
  reg  [ DROP_W-1:0] drops_q;

  wire [       63:0] enable_pad = {{(64 - CHANNELS) {1'b0}}, enable_q[CHANNELS-1:0]};
  wire               keep = report && (loop_out_data[RPT_CHANGE] || enable_pad[report_chan]);
  wire               full = (count_q == FULL);
  wire               push = keep && !full;
  wire               drop = keep && full;
  wire               pop = read_done && (paddr == R_RPT_HI) && (count_q != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= {64{1'b1}};
      count_q  <= {COUNT_W{1'b0}};
      tail_q   <= {INDEX_W{1'b0}};
      drops_q  <= {DROP_W{1'b0}};
    end else begin
      if (write_done && paddr == R_RPT_EN_LO) enable_q[31:0] <= pwdata;
      if (write_done && paddr == R_RPT_EN_HI) enable_q[47:32] <= pwdata[15:0];
      count_q <= count_q + push - pop;
      if (push) tail_q <= tail_q + 1'b1;
      if (write_done && paddr == R_DROP_COUNT) drops_q <= {{(DROP_W - 1) {1'b0}}, drop};
      else if (drop && drops_q != DROP_MAX) drops_q <= drops_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Integration under update
  // ---------------------------------------------------------------------------
  // An INT handed over while the engine is busy with it owes one prompt
  // report with its channel and epoch. Clearing CTRL.ENABLE cancels it.
  reg               open_q;
  reg [        5:0] open_chan_q;
  reg [EPOCH_W-1:0] open_epoch_q;
  reg               halted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= 1'b0;
      open_chan_q  <= 6'd0;
      open_epoch_q <= {EPOCH_W{1'b0}};
      halted_q     <= 1'b0;
    end else if (!regs_enable) begin
      open_q   <= 1'b0;
      halted_q <= 1'b0;
    end else begin
      if (take_update) begin
        open_q       <= 1'b1;
        open_chan_q  <= corr_q_chan;
        open_epoch_q <= corr_q_epoch[EPOCH_W-1:0];
      end else if (prompt) begin
        open_q <= 1'b0;
      end
      if (buf_ovr) halted_q <= 1'b1;
    end
  end

  wire [63:0] live_pad = {{(64 - CHANNELS) {1'b0}}, loop_live};

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // An INT is dropped at handover only after an overrun or for a channel
  // that is no longer live. A report without CHANGE of a channel whose
  // RPT_EN bit is clear is neither written nor counted.
  always @(posedge clk) begin
    if (check) begin
      report_drop_cause : assert (!take_drop || halted_q || !live_pad[corr_q_chan]);
      report_one_open : assert (!(take_update && open_q));
      report_of_open :
      assert (!prompt || (open_q && report_chan == open_chan_q && report_epoch == open_epoch_q));
      report_not_lost : assert (!(open_q && eng_idle));
      report_fifo_write : assert (fifo_write == push);
      report_fifo_tail :
      assert (!push || (regs_ram_addr == tail_q && regs_ram_wdata == loop_out_data));
      report_drop_count :
      assert (!(read_done && paddr == R_DROP_COUNT) || prdata == {16'd0, drops_q});
    end
  end

endmodule
