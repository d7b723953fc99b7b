// =============================================================================
// ga_trk_regs_store.v : report FIFO, measurement rows and sequence lock
// =============================================================================

module ga_trk_regs_store #(
    parameter integer CHANNELS   = 48,
    parameter integer FIFO_DEPTH = 64
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                regs_enable,
    input  wire [CHANNELS-1:0] regs_rpt_off,
    // APB reads
    input  wire                regs_sel_seq,
    input  wire                regs_sel_written_lo,
    input  wire                regs_sel_written_hi,
    input  wire                regs_sel_rpt_hi,
    input  wire                regs_sel_meas,
    input  wire [         8:0] regs_meas_addr,
    input  wire                regs_ram_read,
    output wire                regs_ram_done,
    output wire                regs_rd_blank,
    output wire [        31:0] regs_store_rdata,
    // loop engine output
    input  wire                loop_out_valid,
    output wire                regs_out_ready,
    input  wire [         1:0] loop_out_type,
    input  wire [         5:0] loop_out_chan,
    input  wire [         1:0] loop_out_row,
    input  wire [         5:0] loop_rpt_chan,
    input  wire                loop_rpt_change,
    // events and state
    output wire                regs_push,
    output wire                regs_drop,
    output wire                regs_out_set,
    output wire                regs_state_change,
    output wire [         6:0] regs_fifo_count,
    // report and measurement RAM
    output wire                regs_ram_en,
    output wire                regs_ram_we,
    output wire [         7:0] regs_ram_addr,
    input  wire [        63:0] regs_ram_rdata
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer PTR_W   = 7;
  localparam integer INDEX_W = $clog2(FIFO_DEPTH);
  localparam integer SEQ_W   = 32;
  localparam integer PAD_W   = 64;
  localparam integer DATA_W  = 32;

  localparam [GA_TRK_ROW_W-1:0]  ROW_LAST  = 2'd3;
  localparam [2:0]               MEAS_W1   = 3'd1;
  localparam [GA_TRK_RAM_AW-1:0] MEAS_BASE = GA_TRK_MEAS_BASE[GA_TRK_RAM_AW-1:0];
  // verilog_format: on

  reg                 regs_rd_s1;
  reg                 regs_rd_s2;
  reg                 regs_rd_s3;
  reg                 regs_rd_lo_q;
  reg                 regs_rd_hi_q;
  reg                 regs_rd_blank_q;
  reg  [   PTR_W-1:0] regs_fifo_wr_q;
  reg  [   PTR_W-1:0] regs_fifo_rd_q;
  reg  [   SEQ_W-1:0] regs_seq_q;
  reg                 regs_set_open_q;
  reg  [CHANNELS-1:0] regs_written_q;

  // ---------------------------------------------------------------------------
  // Loop engine output
  // ---------------------------------------------------------------------------
  // The port is held in the cycle that the APB read owns the RAM, so a read
  // sees the FIFO and the measurement rows as they are when it completes.
  wire                regs_hold = regs_rd_s2;
  wire                regs_out_take = loop_out_valid && !regs_hold;
  wire                regs_out_rpt = regs_out_take && (loop_out_type == GA_TRK_O_REPORT);
  wire                regs_out_meas = regs_out_take && (loop_out_type == GA_TRK_O_MEAS);

  assign regs_out_set = regs_out_take && (loop_out_type == GA_TRK_O_SET_DONE);

  // ---------------------------------------------------------------------------
  // Report FIFO
  // ---------------------------------------------------------------------------
  // Pointers count freely, and bit INDEX_W tells a full FIFO from an empty
  // one. The count is their difference, which never exceeds FIFO_DEPTH.
  wire regs_fifo_same = (regs_fifo_wr_q[INDEX_W-1:0] == regs_fifo_rd_q[INDEX_W-1:0]);
  wire regs_fifo_wrap = (regs_fifo_wr_q[INDEX_W] != regs_fifo_rd_q[INDEX_W]);
  wire regs_fifo_full = regs_fifo_same && regs_fifo_wrap;
  wire regs_fifo_empty = regs_fifo_same && !regs_fifo_wrap;

  wire [PAD_W-1:0] regs_rpt_off_pad = {{(PAD_W - CHANNELS) {1'b1}}, regs_rpt_off};
  wire regs_rpt_keep = regs_out_rpt && (loop_rpt_change || !regs_rpt_off_pad[loop_rpt_chan]);

  assign regs_push = regs_rpt_keep && !regs_fifo_full;
  assign regs_drop = regs_rpt_keep && regs_fifo_full;
  wire regs_pop = regs_rd_s3 && regs_sel_rpt_hi && !regs_fifo_empty;
  assign regs_state_change = regs_out_rpt && loop_rpt_change;
  assign regs_fifo_count   = regs_fifo_wr_q - regs_fifo_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_fifo_wr_q <= {PTR_W{1'b0}};
      regs_fifo_rd_q <= {PTR_W{1'b0}};
    end else begin
      if (regs_push) regs_fifo_wr_q <= regs_fifo_wr_q + 1'b1;
      if (regs_pop) regs_fifo_rd_q <= regs_fifo_rd_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence lock
  // ---------------------------------------------------------------------------
  // A set cut short by clearing CTRL.ENABLE leaves SEQ odd. The next set
  // then steps it by two at its first row and to the next even value at its
  // end, so no reader accepts words of the broken set.
  wire regs_set_first = regs_out_meas && !regs_set_open_q;
  wire regs_set_empty = regs_out_set && !regs_set_open_q;
  wire regs_seq_odd = regs_seq_q[0];

  // One incrementer serves both steps. A step by two keeps bit 0 and
  // carries into bit 1, and a step by one flips bit 0 and carries when it
  // was set.
  wire regs_seq_two = (regs_set_first && regs_seq_odd) || (regs_set_empty && !regs_seq_odd);
  wire regs_seq_one = (regs_set_first || regs_out_set) && !regs_seq_two;
  wire regs_seq_carry = regs_seq_two || (regs_seq_one && regs_seq_odd);
  wire [SEQ_W-1:0] regs_seq_next = {
    regs_seq_q[SEQ_W-1:1] + {{(SEQ_W - 2) {1'b0}}, regs_seq_carry}, regs_seq_odd ^ regs_seq_one
  };

  // Written vector
  wire regs_row_last = regs_out_meas && (loop_out_row == ROW_LAST);
  wire regs_written_clear = regs_set_first || regs_set_empty;
  wire [CHANNELS-1:0] regs_written_set;

  genvar chan;
  generate
    for (chan = 0; chan < CHANNELS; chan = chan + 1) begin : g_written
      assign regs_written_set[chan] = regs_row_last && (loop_out_chan == chan);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_seq_q      <= {SEQ_W{1'b0}};
      regs_set_open_q <= 1'b0;
      regs_written_q  <= {CHANNELS{1'b0}};
    end else begin
      regs_seq_q <= regs_seq_next;
      regs_written_q <= (regs_written_clear ? {CHANNELS{1'b0}} : regs_written_q) | regs_written_set;
      if (!regs_enable || regs_out_set) regs_set_open_q <= 1'b0;
      else if (regs_out_meas) regs_set_open_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // APB read pipeline
  // ---------------------------------------------------------------------------
  // A read of RPT_LO, RPT_HI or MEAS takes the RAM port in its third access
  // cycle and completes in its fourth with the RAM output. The FIFO and the
  // written vector cannot change while the port is held, so the half of the
  // RAM word to return is chosen one cycle early and kept in flops.
  wire [GA_TRK_CHAN_W-1:0] regs_meas_chan = regs_meas_addr[8:3];
  wire [2:0] regs_meas_word = regs_meas_addr[2:0];
  wire [PAD_W-1:0] regs_written_pad = {{(PAD_W - CHANNELS) {1'b0}}, regs_written_q};
  wire regs_meas_written = regs_written_pad[regs_meas_chan];

  wire regs_rd_start = regs_ram_read && !(regs_rd_s1 || regs_rd_s2 || regs_rd_s3);
  wire regs_rd_upper = regs_sel_meas ? regs_meas_word[0] : regs_sel_rpt_hi;
  wire regs_rd_valid = regs_sel_meas ? regs_meas_written : !regs_fifo_empty;
  wire regs_rd_state = regs_sel_meas && !regs_meas_written && (regs_meas_word == MEAS_W1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_rd_s1      <= 1'b0;
      regs_rd_s2      <= 1'b0;
      regs_rd_s3      <= 1'b0;
      regs_rd_lo_q    <= 1'b0;
      regs_rd_hi_q    <= 1'b0;
      regs_rd_blank_q <= 1'b0;
    end else begin
      regs_rd_s1      <= regs_rd_start;
      regs_rd_s2      <= regs_rd_s1;
      regs_rd_s3      <= regs_rd_s2;
      regs_rd_lo_q    <= regs_rd_s2 && regs_rd_valid && !regs_rd_upper;
      regs_rd_hi_q    <= regs_rd_s2 && regs_rd_valid && regs_rd_upper;
      regs_rd_blank_q <= regs_rd_s2 && regs_rd_state;
    end
  end

  assign regs_ram_done = regs_rd_s3;
  assign regs_rd_blank = regs_rd_blank_q;

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  // Measurement row r of channel c is at 64 + 4 c + r.
  wire [GA_TRK_RAM_AW-1:0] regs_meas_row = MEAS_BASE + {regs_meas_chan, regs_meas_word[2:1]};
  wire [GA_TRK_RAM_AW-1:0] regs_out_row = MEAS_BASE + {loop_out_chan, loop_out_row};
  wire [GA_TRK_RAM_AW-1:0] regs_rd_row = regs_sel_meas ? regs_meas_row :
                                         {2'b00, regs_fifo_rd_q[INDEX_W-1:0]};
  wire regs_ram_write = regs_push || regs_out_meas;

  assign regs_ram_en = regs_rd_s2 || regs_ram_write;
  assign regs_ram_we = regs_ram_write;
  assign regs_ram_addr = regs_rd_s2 ? regs_rd_row :
                         regs_out_meas ? regs_out_row : {2'b00, regs_fifo_wr_q[INDEX_W-1:0]};

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  assign regs_store_rdata = ({DATA_W{regs_sel_seq}} & regs_seq_q) |
                            ({DATA_W{regs_sel_written_lo}} & regs_written_pad[DATA_W-1:0]) |
                            ({DATA_W{regs_sel_written_hi}} & regs_written_pad[PAD_W-1:DATA_W]) |
                            ({DATA_W{regs_rd_lo_q}} & regs_ram_rdata[DATA_W-1:0]) |
                            ({DATA_W{regs_rd_hi_q}} & regs_ram_rdata[GA_TRK_RAM_DW-1:DATA_W]);

  assign regs_out_ready = !regs_hold;

endmodule
