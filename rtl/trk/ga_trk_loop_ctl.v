// =============================================================================
// ga_trk_loop_ctl.v : control RAM port, interlock and control row writes
// =============================================================================

module ga_trk_loop_ctl (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ctl_clear,
    input  wire        corr_ctl_req,
    input  wire [ 7:0] corr_ctl_addr,
    output wire        loop_ctl_gnt,
    output wire [63:0] loop_ctl_rdata,
    input  wire        corr_q_valid,
    input  wire [ 2:0] corr_q_type,
    input  wire [ 5:0] corr_q_chan,
    output wire        loop_ctl_ram_en,
    output wire        loop_ctl_ram_we,
    output wire [ 7:0] loop_ctl_ram_addr,
    output wire [63:0] loop_ctl_ram_wdata,
    input  wire [63:0] loop_ctl_ram_rdata,
    input  wire [ 1:0] regs_cmd_op,
    input  wire [ 5:0] regs_cmd_chan,
    input  wire        cmd_start,
    output wire        cmd_hold,
    input  wire [47:0] regs_cmd_sample,
    input  wire [31:0] regs_cmd_frac,
    input  wire [ 9:0] regs_cmd_g2,
    input  wire [ 2:0] regs_cmd_len,
    input  wire [ 4:0] regs_cmd_bp,
    input  wire [ 1:0] regs_cmd_pull,
    input  wire [ 1:0] regs_cmd_track,
    input  wire [ 5:0] eng_chan,
    input  wire [ 1:0] eng_kind,
    input  wire        eng_cfg,
    input  wire        eng_cmd,
    input  wire        int_hold,
    input  wire        int_take,
    input  wire        micro_int,
    input  wire        write_go,
    input  wire        write_run,
    input  wire [ 1:0] ctl_first,
    input  wire [ 1:0] ctl_last,
    input  wire        ctl_skip,
    output wire        write_end,
    output wire        ctl1_got,
    output wire [ 3:0] pend_sets,
    input  wire [31:0] carr_word,
    input  wire [31:0] code_word,
    input  wire [ 4:0] spacing
);

  `include "ga_trk_defs.vh"

  localparam integer CHAN_W = GA_TRK_CHAN_W;
  localparam integer WORD_W = GA_TRK_WORD_W;
  localparam integer SET_W = GA_TRK_SET_W;
  localparam integer ROW_W = GA_TRK_ROW_W;
  localparam integer DW = GA_TRK_RAM_DW;
  localparam integer AW = GA_TRK_RAM_AW;

  // Spare bits of control row 1 that park the sets of an outstanding CONFIG
  localparam integer CR_PEND_PULL = 57;
  localparam integer CR_PEND_TRACK = 59;

  localparam [1:0] KIND_INT = 2'd0;
  localparam [1:0] KIND_START = 2'd1;
  localparam [1:0] KIND_CMD = 2'd2;
  localparam [1:0] KIND_DONE = 2'd3;

  reg [2*SET_W-1:0] pend_sets_q;

  // ---------------------------------------------------------------------------
  // Port and interlock
  // ---------------------------------------------------------------------------
  // A channel is pending while the correlator offers one of its INT,
  // START_DONE, STOP_DONE or LATE entries, while one of its INTs is under
  // update, or while one of its commands is taken or with the engine.
  // Once row 0 of a channel is granted, the slot holds the channel until
  // its row 2 is granted, and a command of that channel waits, so a slot
  // reads its three rows as one against every command.
  wire [CHAN_W-1:0] corr_chan = corr_ctl_addr[AW-1:2];
  wire corr_rows_open = corr_ctl_req && (corr_ctl_addr[ROW_W-1:0] != 2'd0);
  wire corr_chan_pending = (eng_cmd && (eng_chan == corr_chan)) ||
      (cmd_start && (regs_cmd_chan == corr_chan)) ||
      (corr_q_valid && (corr_q_type <= GA_TRK_Q_LATE) && (corr_q_chan == corr_chan)) ||
      (int_hold && (eng_chan == corr_chan));

  assign cmd_hold = corr_rows_open && (regs_cmd_chan == corr_chan);

  wire corr_win = corr_ctl_req & ~corr_chan_pending;

  reg eng_ctl_req;
  reg eng_ctl_we;
  reg [ROW_W-1:0] eng_ctl_row;
  reg [DW-1:0] eng_ctl_wdata;
  wire eng_ctl_ack = eng_ctl_req & ~corr_win;

  assign loop_ctl_gnt       = corr_win;
  assign loop_ctl_rdata     = loop_ctl_ram_rdata;
  assign loop_ctl_ram_en    = corr_win | eng_ctl_req;
  assign loop_ctl_ram_we    = ~corr_win & eng_ctl_we;
  assign loop_ctl_ram_addr  = corr_win ? corr_ctl_addr : {eng_chan, eng_ctl_row};
  assign loop_ctl_ram_wdata = eng_ctl_wdata;

  // ---------------------------------------------------------------------------
  // Row contents
  // ---------------------------------------------------------------------------
  // The registers unit holds a command's fields until the engine takes it,
  // which is after its last row write.
  wire cmd_config = (regs_cmd_op == GA_TRK_OP_CONFIG);
  reg [DW-1:0] ctl1_new;

  always @(*) begin
    ctl1_new = loop_ctl_ram_rdata;
    case (eng_kind)
      KIND_START: begin
        ctl1_new = {DW{1'b0}};
        ctl1_new[GA_TRK_CR_FRAC+:WORD_W] = regs_cmd_frac;
        ctl1_new[GA_TRK_CR_G2+:10] = regs_cmd_g2;
        ctl1_new[GA_TRK_CR_LEN+:3] = regs_cmd_len;
        ctl1_new[GA_TRK_CR_BP+:5] = regs_cmd_bp;
        ctl1_new[GA_TRK_CR_SPACING+:5] = spacing;
        ctl1_new[GA_TRK_CR_OP+:2] = GA_TRK_OP_START;
      end
      KIND_CMD: begin
        ctl1_new[GA_TRK_CR_OP+:2] = regs_cmd_op;
        if (cmd_config) begin
          ctl1_new[GA_TRK_CR_LEN+:3] = regs_cmd_len;
          ctl1_new[GA_TRK_CR_BP+:5] = regs_cmd_bp;
          ctl1_new[CR_PEND_PULL+:SET_W] = regs_cmd_pull;
          ctl1_new[CR_PEND_TRACK+:SET_W] = regs_cmd_track;
        end
      end
      KIND_DONE: begin
        ctl1_new[GA_TRK_CR_OP+:2] = GA_TRK_OP_NONE;
      end
      default: begin
        ctl1_new[GA_TRK_CR_SPACING+:5] = spacing;
        if (eng_cfg) begin
          ctl1_new[GA_TRK_CR_OP+:2] = GA_TRK_OP_NONE;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Row writes
  // ---------------------------------------------------------------------------
  // Row 1 is merged straight from the RAM output in the cycle after its read.
  // A write that loses the port to the correlator reads the row again. An
  // update reads row 1 early for the sets of a CONFIG.
  reg [ROW_W-1:0] ctl_row_q;
  reg [ROW_W-1:0] ctl_last_q;
  reg ctl_done_q;
  reg ctl_cap_q;
  reg ctl1_got_q;

  wire ctl_merge = (ctl_row_q == 2'd1) && (eng_kind != KIND_START);

  always @(*) begin
    eng_ctl_req   = 1'b0;
    eng_ctl_we    = 1'b0;
    eng_ctl_row   = ctl_row_q;
    eng_ctl_wdata = {DW{1'b0}};
    if (micro_int && !ctl1_got_q && !ctl_cap_q) begin
      eng_ctl_req = 1'b1;
      eng_ctl_row = 2'd1;
    end else if (write_run && !ctl_done_q) begin
      eng_ctl_req = 1'b1;
      eng_ctl_we  = ~ctl_merge | ctl_cap_q;
      case (ctl_row_q)
        2'd0: eng_ctl_wdata = {code_word, carr_word};
        2'd1: eng_ctl_wdata = ctl1_new;
        default: begin
          eng_ctl_wdata = (eng_kind == KIND_DONE || eng_kind == KIND_INT) ? {DW{1'b0}} :
              {16'd0, regs_cmd_sample};
        end
      endcase
    end
  end

  wire ctl_last_ack = eng_ctl_ack && eng_ctl_we && (ctl_row_q == ctl_last_q);

  assign write_end = ctl_done_q || ctl_last_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_row_q  <= {ROW_W{1'b0}};
      ctl_last_q <= {ROW_W{1'b0}};
      ctl_done_q <= 1'b1;
      ctl_cap_q  <= 1'b0;
      ctl1_got_q <= 1'b0;
    end else if (ctl_clear) begin
      ctl_done_q <= 1'b1;
      ctl_cap_q  <= 1'b0;
      ctl1_got_q <= 1'b0;
    end else begin
      ctl_cap_q <= eng_ctl_ack && !eng_ctl_we;
      if (int_take) begin
        ctl1_got_q <= 1'b0;
      end else if (ctl_cap_q) begin
        ctl1_got_q <= 1'b1;
      end

      if (write_go) begin
        ctl_row_q  <= ctl_first;
        ctl_last_q <= ctl_last;
        ctl_done_q <= ctl_skip;
      end else if (eng_ctl_ack && eng_ctl_we) begin
        ctl_row_q <= ctl_row_q + 1'b1;
        if (ctl_row_q == ctl_last_q) ctl_done_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ctl_cap_q && micro_int) begin
      pend_sets_q <= loop_ctl_ram_rdata[CR_PEND_PULL+:2*SET_W];
    end
  end

  assign ctl1_got  = ctl1_got_q;
  assign pend_sets = pend_sets_q;

endmodule
