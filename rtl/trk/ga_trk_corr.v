// =============================================================================
// ga_trk_corr.v : tracking correlator slot schedule and channel state
// =============================================================================

module ga_trk_corr #(
    parameter integer CHANNELS    = 48,
    parameter integer BLOCK_WORDS = 128
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                regs_enable,
    input  wire [        47:0] regs_tic,
    input  wire [        31:0] regs_tic_period,
    input  wire                regs_tic_arm,
    input  wire                buf_blk_valid,
    input  wire                buf_blk_half,
    input  wire [        47:0] buf_blk_start,
    input  wire                buf_ovr,
    input  wire                buf_rd_gnt,
    input  wire [        63:0] buf_rd_data,
    output wire                corr_rd_req,
    output wire [         7:0] corr_rd_addr,
    output wire                corr_busy,
    input  wire [CHANNELS-1:0] loop_live,
    output wire                corr_ctl_req,
    output wire [         7:0] corr_ctl_addr,
    input  wire                loop_ctl_gnt,
    input  wire [        63:0] loop_ctl_rdata,
    output wire                corr_q_valid,
    input  wire                loop_q_ready,
    output wire [         2:0] corr_q_type,
    output wire [         5:0] corr_q_chan,
    output wire                corr_q_cfg,
    output wire [        31:0] corr_q_epoch,
    output wire [       169:0] corr_q_data,
    output wire                corr_ram_en,
    output wire                corr_ram_we,
    output wire [         7:0] corr_ram_addr,
    output wire [        63:0] corr_ram_wdata,
    input  wire [        63:0] corr_ram_rdata
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer CW = GA_TRK_CHAN_W;
  localparam integer WW = 7;
  localparam integer POS_W = WW + GA_TRK_LANE_W;
  localparam integer LANES = GA_TRK_LANES;
  localparam integer ACC_ALL_W = 6 * GA_TRK_ACC_W;
  localparam integer CHIP_W = GA_TRK_CHIP_W;
  localparam integer PHASE_W = 2 * GA_TRK_WORD_W;
  localparam integer CODE_POS_W = CHIP_W + GA_TRK_WORD_W;
  localparam integer PROD_W = GA_TRK_WORD_W + GA_TRK_LANE_W;
  localparam integer FRONT_W = 45;

  localparam integer LAST_WORD_I = BLOCK_WORDS - 1;
  localparam integer LAST_CHAN_I = CHANNELS - 1;
  localparam integer BLOCK_SMP_I = BLOCK_WORDS * GA_TRK_LANES;

  localparam [WW-1:0] LAST_WORD = LAST_WORD_I[WW-1:0];
  localparam [CW-1:0] LAST_CHAN = LAST_CHAN_I[CW-1:0];
  localparam [GA_TRK_COUNT_W:0] BLOCK_SMP = {{(GA_TRK_COUNT_W - 30) {1'b0}}, BLOCK_SMP_I[30:0]};
  localparam [GA_TRK_RAM_AW-1:0] HALF_WORDS = 8'd128;
  localparam [2:0] LAST_ROW = 3'd4;
  localparam [2:0] FRONT_ROW = 3'd2;
  localparam integer PF_ROWS = 3;

  localparam [CHIP_W-1:0] CHIP_LAST = 11'd1022;
  localparam [CHIP_W-1:0] CHIP_LEN = 11'd1023;
  localparam [4:0] MS20_LAST = 5'd19;
  localparam [17:0] OFS_CHIP = 18'h10000;

  // Slot actions
  localparam [2:0] ACT_SKIP = 3'd0;
  localparam [2:0] ACT_LATE = 3'd1;
  localparam [2:0] ACT_RUN = 3'd2;
  localparam [2:0] ACT_START = 3'd3;
  localparam [2:0] ACT_STOP = 3'd4;

  // CONFIG application
  localparam [1:0] CFG_NONE = 2'd0;
  localparam [1:0] CFG_ANY = 2'd1;
  localparam [1:0] CFG_AT = 2'd2;

  // Prefetch states
  localparam [3:0] PF_IDLE = 4'd0;
  localparam [3:0] PF_SLOT = 4'd1;
  localparam [3:0] PF_CTL = 4'd2;
  localparam [3:0] PF_CTL_WAIT = 4'd3;
  localparam [3:0] PF_DIFF = 4'd4;
  localparam [3:0] PF_DECIDE = 4'd5;
  localparam [3:0] PF_STATE = 4'd6;
  localparam [3:0] PF_STATE_WAIT = 4'd7;
  localparam [3:0] PF_ACTION = 4'd8;
  localparam [3:0] PF_MUL = 4'd9;
  localparam [3:0] PF_INIT = 4'd10;
  localparam [3:0] PF_FULL = 4'd11;
  localparam [3:0] PF_DONE = 4'd12;

  // Block states
  localparam [2:0] BK_IDLE = 3'd0;
  localparam [2:0] BK_TIC_COPY = 3'd1;
  localparam [2:0] BK_TIC_STEP = 3'd2;
  localparam [2:0] BK_TIC_SEEK = 3'd3;
  localparam [2:0] BK_RUN = 3'd4;
  localparam [2:0] BK_SET = 3'd5;
  localparam [2:0] BK_END = 3'd6;

  // Front states
  localparam [1:0] FR_IDLE = 2'd0;
  localparam [1:0] FR_RUN = 2'd1;
  localparam [1:0] FR_HAND = 2'd2;

  // Tail states
  localparam [2:0] TL_IDLE = 3'd0;
  localparam [2:0] TL_DRAIN = 3'd1;
  localparam [2:0] TL_WRITE = 3'd2;
  localparam [2:0] TL_CMD = 3'd3;
  localparam [2:0] TL_SNAP = 3'd4;
  localparam [2:0] TL_MUL = 3'd5;
  localparam [2:0] TL_EARLY = 3'd6;

  // ---------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------
  function automatic [GA_TRK_WORD_W-1:0] lfsr_step12;
    input [GA_TRK_WORD_W-1:0] state;
    integer i;
    reg [GA_TRK_WORD_W-1:0] s;
    begin
      s = state;
      for (i = 0; i < GA_TRK_LFSR_STEPS; i = i + 1) begin
        s = (s >> 1) ^ (s[0] ? GA_TRK_LFSR_MASK : {GA_TRK_WORD_W{1'b0}});
      end
      lfsr_step12 = s;
    end
  endfunction

  // The epoch ends an integration if ((ms20 - bp) mod 20) mod L is zero.
  function automatic int_ends;
    input [4:0] ms20;
    input [4:0] bp;
    input [2:0] len;
    reg [5:0] diff;
    begin
      diff = (ms20 >= bp) ? {1'b0, ms20} - {1'b0, bp} : {1'b0, ms20} + 6'd20 - {1'b0, bp};
      case (len)
        3'd0:    int_ends = 1'b1;
        3'd1:    int_ends = ~diff[0];
        3'd2:    int_ends = (diff[1:0] == 2'd0);
        3'd3:    int_ends = (diff == 6'd0) | (diff == 6'd5) | (diff == 6'd10) | (diff == 6'd15);
        3'd4:    int_ends = (diff == 6'd0) | (diff == 6'd10);
        default: int_ends = (diff == 6'd0);
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bank clear
  // ---------------------------------------------------------------------------
  // An overrun abandons the block, and a disable also clears the dither
  // and the TIC.
  wire corr_clear;

  assign corr_clear = ~regs_enable | buf_ovr;

  // ---------------------------------------------------------------------------
  // Forward declarations
  // ---------------------------------------------------------------------------
  reg  [               2:0] bk_state;
  reg                       bk_half;
  reg  [GA_TRK_COUNT_W-1:0] bk_start;
  reg                       bk_busy;
  reg                       bk_tic_hit;
  reg  [         POS_W-1:0] bk_tic_pos;

  reg  [               3:0] pf_state;
  reg  [GA_TRK_COUNT_W-1:0] pf_ctl2;
  reg                       pf_borrow;
  reg  [               1:0] fr_state;
  reg  [               2:0] tl_state;

  reg                       out_valid;
  reg                       int_pend;
  wire                      out_free;
  wire                      out_int_load;
  wire                      out_set_load;

  wire                      tl_ram_we;
  wire                      tl_early;
  wire                      tl_acc_busy;
  wire                      pf_acc_wait;
  wire                      pf_acc_zero;
  reg  [               2:0] pf_acc_rows;

  assign out_free = ~out_valid | loop_q_ready;

  // ---------------------------------------------------------------------------
  // TIC
  // ---------------------------------------------------------------------------
  // The block works on its own copy, so a TIC armed while the block runs
  // applies from the next block.
  reg  [GA_TRK_COUNT_W-1:0] tic_value;
  reg                       tic_armed;
  reg                       tic_fresh;
  reg  [GA_TRK_COUNT_W-1:0] tic_copy;
  reg                       tic_copy_armed;

  wire [GA_TRK_COUNT_W-1:0] tic_copy_next;
  wire                      tic_copy_before;
  wire [  GA_TRK_COUNT_W:0] tic_copy_ofs;
  wire                      tic_step_end;
  wire [  GA_TRK_COUNT_W:0] count_diff;

  // One subtractor for the TIC at the block start and for each command
  // sample during the preload
  assign count_diff = {1'b0, (pf_state == PF_DIFF) ? pf_ctl2 : tic_copy} - {1'b0, bk_start};

  assign tic_copy_next   = tic_copy + {{(GA_TRK_COUNT_W - GA_TRK_WORD_W) {1'b0}}, regs_tic_period};
  assign tic_copy_before = tic_copy_ofs[GA_TRK_COUNT_W];
  assign tic_copy_ofs    = count_diff;
  assign tic_step_end    = out_set_load & ~tic_fresh & ~regs_tic_arm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tic_value      <= {GA_TRK_COUNT_W{1'b0}};
      tic_armed      <= 1'b0;
      tic_fresh      <= 1'b0;
      tic_copy       <= {GA_TRK_COUNT_W{1'b0}};
      tic_copy_armed <= 1'b0;
    end else begin
      if (!regs_enable) begin
        tic_armed <= 1'b0;
      end else if (regs_tic_arm) begin
        tic_value <= regs_tic;
        tic_armed <= 1'b1;
        tic_fresh <= 1'b1;
      end else if (bk_state == BK_TIC_SEEK && !tic_fresh) begin
        tic_value <= tic_copy;
        tic_armed <= tic_copy_armed;
      end else if (tic_step_end) begin
        tic_value <= tic_copy_next;
        tic_armed <= (regs_tic_period != {GA_TRK_WORD_W{1'b0}});
      end
      if (bk_state == BK_TIC_COPY) begin
        tic_copy       <= tic_value;
        tic_copy_armed <= tic_armed;
        if (!regs_tic_arm) begin
          tic_fresh <= 1'b0;
        end
      end else if (bk_state == BK_TIC_STEP && tic_copy_armed && tic_copy_before) begin
        tic_copy       <= tic_copy_next;
        tic_copy_armed <= (regs_tic_period != {GA_TRK_WORD_W{1'b0}});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block sequence
  // ---------------------------------------------------------------------------
  wire bk_slots_done;
  wire bk_last_taken;

  assign bk_slots_done = (pf_state == PF_DONE) && (fr_state == FR_IDLE) && (tl_state == TL_IDLE) &&
      !int_pend;
  assign bk_last_taken = !out_valid || loop_q_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_state   <= BK_IDLE;
      bk_half    <= 1'b0;
      bk_start   <= {GA_TRK_COUNT_W{1'b0}};
      bk_busy    <= 1'b0;
      bk_tic_hit <= 1'b0;
      bk_tic_pos <= {POS_W{1'b0}};
    end else begin
      case (bk_state)
        BK_IDLE: begin
          if (buf_blk_valid) begin
            bk_state <= BK_TIC_COPY;
            bk_half  <= buf_blk_half;
            bk_start <= buf_blk_start;
            bk_busy  <= 1'b1;
          end
        end
        BK_TIC_COPY: begin
          bk_state <= BK_TIC_STEP;
        end
        BK_TIC_STEP: begin
          bk_state <= BK_TIC_SEEK;
        end
        BK_TIC_SEEK: begin
          bk_state <= BK_RUN;
          bk_tic_hit <= tic_copy_armed && !tic_copy_ofs[GA_TRK_COUNT_W] && (tic_copy_ofs < BLOCK_SMP);
          bk_tic_pos <= tic_copy_ofs[POS_W-1:0];
        end
        BK_RUN: begin
          if (bk_slots_done) begin
            bk_state <= bk_tic_hit ? BK_SET : BK_END;
          end
        end
        BK_SET: begin
          if (out_set_load) begin
            bk_state <= BK_END;
          end
        end
        default: begin
          if (bk_last_taken) begin
            bk_state   <= BK_IDLE;
            bk_busy    <= 1'b0;
            bk_tic_hit <= 1'b0;
          end
        end
      endcase
      if (corr_clear) begin
        bk_state   <= BK_IDLE;
        bk_busy    <= 1'b0;
        bk_tic_hit <= 1'b0;
      end
    end
  end

  assign corr_busy = bk_busy;

  // ---------------------------------------------------------------------------
  // Dither
  // ---------------------------------------------------------------------------
  reg  [GA_TRK_WORD_W-1:0] lfsr;
  wire [GA_TRK_WORD_W-1:0] lfsr_next;

  assign lfsr_next = lfsr_step12(lfsr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr <= GA_TRK_LFSR_SEED;
    end else if (!regs_enable) begin
      lfsr <= GA_TRK_LFSR_SEED;
    end else if (pf_state == PF_SLOT && !buf_ovr) begin
      lfsr <= lfsr_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch of the next slot
  // ---------------------------------------------------------------------------
  // Control rows, then state rows or the start state, all while the
  // previous slot runs.
  reg  [             CW-1:0] pf_chan;
  reg  [                2:0] pf_row;
  reg                        pf_ctl_rd_d;
  reg                        pf_st_rd_d;
  reg  [                2:0] pf_row_d;
  reg  [  GA_TRK_RAM_DW-1:0] pf_ctl0;
  reg  [               56:0] pf_ctl1;
  reg  [  GA_TRK_RAM_DW-1:0] pf_st            [0:PF_ROWS-1];
  reg                        pf_before;
  reg                        pf_inside;
  reg  [          POS_W-1:0] pf_pos;
  reg  [                2:0] pf_act;
  reg  [                1:0] pf_cfg;
  reg                        pf_arm;
  reg                        pf_snap;
  reg  [                1:0] pf_mul_step;
  reg  [GA_TRK_DITHER_W-1:0] pf_dither;

  wire                       pf_take;
  wire [        (1<<CW)-1:0] pf_live;
  wire [    GA_TRK_OP_W-1:0] pf_op;
  wire [  GA_TRK_WORD_W-1:0] pf_carr_word;
  wire [  GA_TRK_WORD_W-1:0] pf_code_word;
  wire                       pf_ctl_fire;
  wire                       pf_st_req;
  wire                       pf_st_fire;
  wire                       pf_armed_in;
  wire                       pf_mul_bit;
  wire [     CODE_POS_W-1:0] pf_mul_code_base;
  wire [     CODE_POS_W-1:0] pf_mul_code_next;
  wire [         PROD_W-1:0] pf_mul_carr_next;
  wire [     CODE_POS_W-1:0] pf_mul_code;
  wire [         PROD_W-1:0] pf_mul_carr;

  assign pf_live = {{((1 << CW) - CHANNELS) {1'b0}}, loop_live};
  assign pf_op = pf_ctl1[GA_TRK_CR_OP+:GA_TRK_OP_W];
  assign pf_carr_word = pf_ctl0[GA_TRK_CR_CARR+:GA_TRK_WORD_W];
  assign pf_code_word = pf_ctl0[GA_TRK_CR_CODE+:GA_TRK_WORD_W];
  assign pf_ctl_fire = (pf_state == PF_CTL) && loop_ctl_gnt;
  assign pf_st_req = (pf_state == PF_STATE) && !tl_ram_we && !tl_acc_busy;
  assign pf_st_fire = pf_st_req;

  // Start state at lane 0 of the start word, the words times k0 taken off
  // one bit of k0 per step. The products build up in the state rows, which
  // a START does not read.
  assign pf_mul_code = {pf_st[2][CHIP_W-1:0], pf_st[1][GA_TRK_WORD_W-1:0]};
  assign pf_mul_carr = pf_st[0][PROD_W-1:0];
  assign pf_mul_bit = pf_pos[{2'b00, pf_mul_step}];
  assign pf_mul_code_base = (pf_mul_step == 2'd0) ?
      {CHIP_LEN, pf_ctl1[GA_TRK_CR_FRAC+:GA_TRK_WORD_W]} : pf_mul_code;
  assign pf_mul_code_next = pf_mul_code_base -
      (pf_mul_bit ? ({{CHIP_W{1'b0}}, pf_code_word} << pf_mul_step) : {CODE_POS_W{1'b0}});
  assign pf_mul_carr_next = ((pf_mul_step == 2'd0) ? {PROD_W{1'b0}} : pf_mul_carr) -
      (pf_mul_bit ? ({{GA_TRK_LANE_W{pf_carr_word[GA_TRK_WORD_W-1]}}, pf_carr_word} <<
      pf_mul_step) : {PROD_W{1'b0}});


  always @(posedge clk or negedge rst_n) begin : p_prefetch
    integer r;

    if (!rst_n) begin
      pf_state    <= PF_IDLE;
      pf_chan     <= {CW{1'b0}};
      pf_row      <= 3'd0;
      pf_ctl_rd_d <= 1'b0;
      pf_st_rd_d  <= 1'b0;
      pf_row_d    <= 3'd0;
      pf_ctl0     <= {GA_TRK_RAM_DW{1'b0}};
      pf_ctl1     <= 57'd0;
      pf_ctl2     <= {GA_TRK_COUNT_W{1'b0}};
      pf_borrow   <= 1'b0;
      pf_before   <= 1'b0;
      pf_inside   <= 1'b0;
      pf_pos      <= {POS_W{1'b0}};
      pf_act      <= ACT_SKIP;
      pf_cfg      <= CFG_NONE;
      pf_arm      <= 1'b0;
      pf_snap     <= 1'b0;
      pf_mul_step <= 2'd0;
      pf_dither   <= {GA_TRK_DITHER_W{1'b0}};
      for (r = 0; r < PF_ROWS; r = r + 1) begin
        pf_st[r] <= {GA_TRK_RAM_DW{1'b0}};
      end
    end else begin
      pf_ctl_rd_d <= pf_ctl_fire;
      pf_st_rd_d  <= pf_st_fire;
      if (pf_ctl_fire || pf_st_fire) begin
        pf_row_d <= pf_row;
      end

      // Registered RAM outputs
      if (pf_ctl_rd_d) begin
        case (pf_row_d)
          3'd0:    pf_ctl0 <= loop_ctl_rdata;
          3'd1:    pf_ctl1 <= loop_ctl_rdata[56:0];
          default: pf_ctl2 <= loop_ctl_rdata[GA_TRK_CR_SAMPLE+:GA_TRK_COUNT_W];
        endcase
      end
      if (pf_st_rd_d && pf_row_d <= FRONT_ROW) begin
        pf_st[pf_row_d[1:0]] <= corr_ram_rdata;
      end

      case (pf_state)
        PF_IDLE: begin
          if (bk_state == BK_TIC_SEEK) begin
            pf_state <= PF_SLOT;
            pf_chan  <= {CW{1'b0}};
          end
        end
        PF_SLOT: begin
          pf_dither <= lfsr_next[GA_TRK_DITHER_W-1:0];
          if (pf_live[pf_chan]) begin
            pf_state <= PF_CTL;
            pf_row   <= 3'd0;
          end else if (pf_chan == LAST_CHAN) begin
            pf_state <= PF_DONE;
          end else begin
            pf_chan <= pf_chan + 1'b1;
          end
        end
        PF_CTL: begin
          if (loop_ctl_gnt) begin
            pf_row <= pf_row + 1'b1;
            if (pf_row == 3'd2) begin
              pf_state <= PF_CTL_WAIT;
            end
          end
        end
        PF_CTL_WAIT: begin
          pf_state <= PF_DIFF;
        end
        PF_DIFF: begin
          pf_ctl2   <= count_diff[GA_TRK_COUNT_W-1:0];
          pf_borrow <= count_diff[GA_TRK_COUNT_W];
          pf_state  <= PF_DECIDE;
        end
        PF_DECIDE: begin
          pf_before <= pf_borrow;
          pf_inside <= !pf_borrow && ({1'b0, pf_ctl2} < BLOCK_SMP);
          pf_pos    <= pf_ctl2[POS_W-1:0];
          pf_row    <= 3'd0;
          pf_state  <= (pf_op == GA_TRK_OP_START) ? PF_ACTION : PF_STATE;
        end
        PF_STATE: begin
          if (pf_st_fire) begin
            pf_row <= pf_row + 1'b1;
            if (pf_row == LAST_ROW) begin
              pf_state <= PF_STATE_WAIT;
            end
          end
        end
        PF_STATE_WAIT: begin
          pf_state <= PF_ACTION;
        end
        PF_ACTION: begin
          pf_arm      <= 1'b0;
          pf_cfg      <= CFG_NONE;
          pf_mul_step <= 2'd0;
          case (pf_op)
            GA_TRK_OP_START: begin
              pf_act <= pf_before ? ACT_LATE : (pf_inside ? ACT_START : ACT_SKIP);
            end
            GA_TRK_OP_STOP: begin
              pf_act <= pf_before ? ACT_LATE : (pf_inside ? ACT_STOP : ACT_RUN);
            end
            GA_TRK_OP_CONFIG: begin
              if (pf_armed_in) begin
                pf_act <= ACT_RUN;
                pf_cfg <= pf_inside ? CFG_AT : CFG_ANY;
                pf_arm <= 1'b1;
              end else if (pf_before) begin
                pf_act <= ACT_LATE;
              end else if (pf_inside) begin
                pf_act <= ACT_RUN;
                pf_cfg <= CFG_AT;
                pf_arm <= 1'b1;
              end else begin
                pf_act <= ACT_RUN;
              end
            end
            default: begin
              pf_act <= ACT_RUN;
            end
          endcase
          pf_state <= PF_MUL;
        end
        PF_MUL: begin
          pf_mul_step <= pf_mul_step + 1'b1;
          if (pf_act == ACT_START) begin
            pf_st[0][PROD_W-1:0] <= pf_mul_carr_next;
            pf_st[1][GA_TRK_WORD_W-1:0] <= pf_mul_code_next[GA_TRK_WORD_W-1:0];
            pf_st[2][CHIP_W-1:0] <= pf_mul_code_next[CODE_POS_W-1:GA_TRK_WORD_W];
          end
          if (pf_mul_step == 2'd3) begin
            pf_state <= PF_INIT;
          end
          if (pf_mul_step == 2'd0) begin
            pf_snap <= bk_tic_hit && (pf_act != ACT_SKIP) && (pf_act != ACT_LATE) &&
                ((pf_act != ACT_START) || (bk_tic_pos >= pf_pos)) &&
                ((pf_act != ACT_STOP) || (bk_tic_pos < pf_pos));
          end
        end
        PF_INIT: begin
          if (pf_act == ACT_START) begin
            pf_st[0] <= {{(PHASE_W - PROD_W) {pf_mul_carr[PROD_W-1]}}, pf_mul_carr};
            pf_st[1] <= {{GA_TRK_EPOCH_W{1'b1}}, pf_mul_code[GA_TRK_WORD_W-1:0]};
            pf_st[2] <= {
              {(GA_TRK_RAM_DW - FRONT_W) {1'b0}},
              1'b0,
              pf_ctl1[GA_TRK_CR_BP+:GA_TRK_BP_W],
              pf_ctl1[GA_TRK_CR_LEN+:GA_TRK_LEN_W],
              MS20_LAST,
              pf_ctl1[GA_TRK_CR_G2+:GA_TRK_G_W],
              {GA_TRK_G_W{1'b0}},
              pf_mul_code[CODE_POS_W-1:GA_TRK_WORD_W]
            };
          end
          if (!pf_acc_wait) begin
            pf_state <= PF_FULL;
          end
        end
        PF_FULL: begin
          if (pf_take) begin
            if (pf_chan == LAST_CHAN) begin
              pf_state <= PF_DONE;
            end else begin
              pf_state <= PF_SLOT;
              pf_chan  <= pf_chan + 1'b1;
            end
          end
        end
        PF_DONE: begin
          if (bk_state == BK_IDLE) begin
            pf_state <= PF_IDLE;
          end
        end
        default: begin
          pf_state <= PF_IDLE;
        end
      endcase
      if (corr_clear) begin
        pf_state    <= PF_IDLE;
        pf_ctl_rd_d <= 1'b0;
        pf_st_rd_d  <= 1'b0;
      end
    end
  end

  assign corr_ctl_req  = (pf_state == PF_CTL);
  assign corr_ctl_addr = {pf_chan, pf_row[1:0]};

  // Next state fields. Row 0 holds the carrier phase, row 1 the epoch and
  // the code fraction, and rows 2 to 4 the fields below.
  wire [       PHASE_W-1:0] pf_ns_carr;
  wire [ GA_TRK_WORD_W-1:0] pf_ns_frac;
  wire [GA_TRK_EPOCH_W-1:0] pf_ns_epoch;
  wire [        CHIP_W-1:0] pf_ns_chip;
  wire [    GA_TRK_G_W-1:0] pf_ns_g1;
  wire [    GA_TRK_G_W-1:0] pf_ns_g2;
  wire [               4:0] pf_ns_ms20;
  wire [  GA_TRK_LEN_W-1:0] pf_ns_len;
  wire [   GA_TRK_BP_W-1:0] pf_ns_bp;

  // Spare bits 47:45 of row 2, and the sums, which go to the lanes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ GA_TRK_RAM_DW-1:0] pf_rows_hi;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pf_rows_hi  = pf_st[2];
  assign pf_armed_in = pf_rows_hi[44];
  assign pf_ns_carr  = pf_st[0];
  assign pf_ns_frac  = pf_st[1][GA_TRK_WORD_W-1:0];
  assign pf_ns_epoch = pf_st[1][GA_TRK_RAM_DW-1:GA_TRK_WORD_W];
  assign pf_ns_chip  = pf_rows_hi[10:0];
  assign pf_ns_g1    = pf_rows_hi[20:11];
  assign pf_ns_g2    = pf_rows_hi[30:21];
  assign pf_ns_ms20  = pf_rows_hi[35:31];
  assign pf_ns_len   = pf_rows_hi[38:36];
  assign pf_ns_bp    = pf_rows_hi[43:39];

  // ---------------------------------------------------------------------------
  // Slot start
  // ---------------------------------------------------------------------------
  wire fr_start;
  wire fr_tokens;

  assign pf_take   = (pf_state == PF_FULL) && (fr_state == FR_IDLE) && !tl_early;
  assign fr_tokens = (pf_act == ACT_RUN) || (pf_act == ACT_START) || (pf_act == ACT_STOP);
  assign fr_start  = pf_take && fr_tokens;

  // Slot constants
  reg  [              CW-1:0] fr_chan;
  reg  [                 2:0] fr_act;
  reg                         fr_bank;
  reg  [   GA_TRK_WORD_W-1:0] fr_code_word;
  reg  [   GA_TRK_WORD_W-1:0] fr_carr_word;
  reg  [              WW-1:0] fr_first_word;
  reg  [              WW-1:0] fr_last_word;
  reg  [           POS_W-1:0] fr_pos;
  reg  [    GA_TRK_LEN_W-1:0] fr_cfg_len;
  reg  [     GA_TRK_BP_W-1:0] fr_cfg_bp;
  reg                         fr_snap;
  reg  [                17:0] fr_ofs;
  reg  [GA_TRK_SPACING_W-1:0] fr_spacing;

  wire [                17:0] fr_ofs_next;

  // d = (state mod 4096) - 2048 plus one chip, so the sums stay positive
  assign fr_ofs_next = {{7{~pf_dither[GA_TRK_DITHER_W-1]}}, pf_dither[GA_TRK_DITHER_W-2:0]} + OFS_CHIP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_chan       <= {CW{1'b0}};
      fr_act        <= ACT_SKIP;
      fr_bank       <= 1'b0;
      fr_code_word  <= {GA_TRK_WORD_W{1'b0}};
      fr_carr_word  <= {GA_TRK_WORD_W{1'b0}};
      fr_first_word <= {WW{1'b0}};
      fr_last_word  <= {WW{1'b0}};
      fr_pos        <= {POS_W{1'b0}};
      fr_cfg_len    <= {GA_TRK_LEN_W{1'b0}};
      fr_cfg_bp     <= {GA_TRK_BP_W{1'b0}};
      fr_snap       <= 1'b0;
      fr_ofs        <= 18'd0;
      fr_spacing    <= {GA_TRK_SPACING_W{1'b0}};
    end else if (pf_take) begin
      fr_chan       <= pf_chan;
      fr_act        <= pf_act;
      fr_code_word  <= pf_code_word;
      fr_carr_word  <= pf_carr_word;
      fr_first_word <= (pf_act == ACT_START) ? pf_pos[POS_W-1:GA_TRK_LANE_W] : {WW{1'b0}};
      fr_last_word  <= (pf_act == ACT_STOP) ? pf_pos[POS_W-1:GA_TRK_LANE_W] : LAST_WORD;
      fr_pos        <= pf_pos;
      fr_cfg_len    <= pf_ctl1[GA_TRK_CR_LEN+:GA_TRK_LEN_W];
      fr_cfg_bp     <= pf_ctl1[GA_TRK_CR_BP+:GA_TRK_BP_W];
      fr_snap       <= pf_snap;
      fr_ofs        <= fr_ofs_next;
      fr_spacing    <= pf_ctl1[GA_TRK_CR_SPACING+:GA_TRK_SPACING_W];
      if (fr_tokens) begin
        fr_bank <= ~fr_bank;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Front stage 0: lane-0 NCO state of the next word
  // ---------------------------------------------------------------------------
  reg  [GA_TRK_WORD_W-1:0] f0_frac;
  reg  [      PHASE_W-1:0] f0_carr;
  reg  [           WW-1:0] f0_word;
  reg                      f0_valid;
  reg                      f1_valid;
  reg                      f3_valid;
  reg  [           WW-1:0] f1_word;
  reg  [           WW-1:0] f3_word;
  reg  [              1:0] f1_step;
  reg  [              1:0] f3_step;

  wire                     f_adv;
  wire [GA_TRK_WORD_W+1:0] f0_sum;
  wire [      PHASE_W-1:0] f0_carr_next;

  assign f0_sum = {2'b00, f0_frac} + {fr_code_word[GA_TRK_WORD_W-3:0], 4'd0};
  assign f0_carr_next = f0_carr + {{(PHASE_W - PROD_W) {fr_carr_word[GA_TRK_WORD_W-1]}},
                                   fr_carr_word, 4'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f0_frac  <= {GA_TRK_WORD_W{1'b0}};
      f0_carr  <= {PHASE_W{1'b0}};
      f0_word  <= {WW{1'b0}};
      f0_valid <= 1'b0;
      f1_valid <= 1'b0;
      f3_valid <= 1'b0;
      f1_word  <= {WW{1'b0}};
      f3_word  <= {WW{1'b0}};
      f1_step  <= 2'd0;
      f3_step  <= 2'd0;
    end else begin
      if (fr_start) begin
        f0_frac  <= pf_ns_frac;
        f0_carr  <= pf_ns_carr;
        f0_word  <= (pf_act == ACT_START) ? pf_pos[POS_W-1:GA_TRK_LANE_W] : {WW{1'b0}};
        f0_valid <= 1'b1;
      end else if (f_adv) begin
        if (f0_valid) begin
          f0_frac  <= f0_sum[GA_TRK_WORD_W-1:0];
          f0_carr  <= f0_carr_next;
          f0_word  <= f0_word + 1'b1;
          f0_valid <= (f0_word != fr_last_word);
        end
        f1_valid <= f0_valid;
        f3_valid <= f1_valid;
        f1_word  <= f0_word;
        f3_word  <= f1_word;
        f1_step  <= f0_sum[GA_TRK_WORD_W+1:GA_TRK_WORD_W];
        f3_step  <= f1_step;
      end
      if (corr_clear) begin
        f0_valid <= 1'b0;
        f1_valid <= 1'b0;
        f3_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Front stage 3: epochs, code state and word issue
  // ---------------------------------------------------------------------------
  reg  [        CHIP_W-1:0] f3_chip;
  reg  [GA_TRK_EPOCH_W-1:0] f3_epoch;
  reg  [               4:0] f3_ms20;
  reg  [  GA_TRK_LEN_W-1:0] f3_len;
  reg  [   GA_TRK_BP_W-1:0] f3_bp;
  reg                       f3_armed;
  reg                       f3_pass;
  reg  [               1:0] f3_cfg;
  reg                       f3_chip_ge;
  reg                       f3_chip_last;
  reg                       f3_first_epoch;
  reg                       f3_ends;

  wire [         LANES-1:0] lane_hit;
  wire [               3:0] code_window;
  wire [    GA_TRK_G_W-1:0] code_g1;
  wire [    GA_TRK_G_W-1:0] code_g2;

  wire [         LANES-1:0] f3_hit;
  wire [         LANES-1:0] f3_allow;
  wire                      f3_start_word;
  wire                      f3_stop_word;
  wire                      f3_found;
  wire [         LANES-1:0] f3_below_pos;
  wire [         LANES-1:0] f3_base_mask;
  wire [         LANES-1:0] f3_mask;
  wire [GA_TRK_EPOCH_W-1:0] f3_epoch_next;
  wire [               4:0] f3_ms20_next;
  wire [               4:0] f3_ms20_after;
  wire [  GA_TRK_LEN_W-1:0] f3_len_next;
  wire [   GA_TRK_BP_W-1:0] f3_bp_next;
  wire                      f3_cfg_at;
  wire                      f3_cfg_hit;
  wire                      f3_event;
  wire                      f3_tok_int;
  wire                      f3_tok_restart;
  wire                      f3_tok_last;
  wire                      f3_int_ok;
  wire                      f3_req;
  wire                      f3_fire;
  wire                      f3_done;
  wire [        CHIP_W-1:0] f3_chip_next;
  wire [               4:0] start_ms20_next;

  genvar g;

  // U_k = code_chip + (P_k >> 16) reaches 1023. The lanes that reach it
  // form a tail of the word, so the lanes before the epoch are the others.
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_hit
      assign f3_hit[g] = f3_chip_ge || (f3_chip_last && lane_hit[g]);
      assign f3_below_pos[g] = (g < fr_pos[GA_TRK_LANE_W-1:0]);
    end
  endgenerate

  // An epoch at or after the STOP lane is past the end of the channel.
  assign f3_start_word = (fr_act == ACT_START) && (f3_word == fr_first_word);
  assign f3_stop_word = (fr_act == ACT_STOP) && (f3_word == fr_last_word);
  assign f3_allow = f3_stop_word ? f3_below_pos : {LANES{1'b1}};
  assign f3_found = |(f3_hit & f3_allow);
  assign f3_base_mask   = f3_start_word ? ~f3_below_pos : (f3_stop_word ? f3_below_pos : {LANES{1'b1}});
  assign f3_mask        = !f3_found ? f3_base_mask :
      (f3_pass ? (f3_base_mask & f3_hit) : (f3_base_mask & ~f3_hit));

  // The end test of the next epoch is kept ready in f3_ends.
  assign f3_epoch_next = f3_epoch + 1'b1;
  assign f3_ms20_next = (f3_ms20 == MS20_LAST) ? 5'd0 : f3_ms20 + 1'b1;
  assign f3_ms20_after = (f3_ms20_next == MS20_LAST) ? 5'd0 : f3_ms20_next + 1'b1;
  assign start_ms20_next = (pf_ns_ms20 == MS20_LAST) ? 5'd0 : pf_ns_ms20 + 1'b1;
  assign f3_cfg_at = (f3_word > fr_pos[POS_W-1:GA_TRK_LANE_W]) ||
      ((f3_word == fr_pos[POS_W-1:GA_TRK_LANE_W]) && !(|(f3_hit & f3_below_pos)));
  assign f3_cfg_hit = f3_ends && ((f3_cfg == CFG_ANY) || ((f3_cfg == CFG_AT) && f3_cfg_at));
  assign f3_len_next = f3_cfg_hit ? fr_cfg_len : f3_len;
  assign f3_bp_next = f3_cfg_hit ? fr_cfg_bp : f3_bp;
  assign f3_event = f3_found && !f3_pass;
  assign f3_tok_int = f3_event && f3_ends;
  assign f3_tok_restart = f3_event && (f3_ends || f3_first_epoch);
  assign f3_tok_last = (f3_word == fr_last_word) && (!f3_found || f3_pass);

  // One integration at a time, into an empty queue register, with the
  // previous slot's entries all sent, so that entries keep their order.
  assign f3_int_ok = !int_pend && !out_valid && (tl_state == TL_IDLE);
  assign f3_req = f3_valid && (fr_state == FR_RUN) && (!f3_tok_int || f3_int_ok);
  assign f3_fire = f3_req && buf_rd_gnt;
  assign f3_done = f3_fire && (!f3_found || f3_pass);
  assign f_adv = !f3_valid || f3_done;
  assign f3_chip_next   = f3_chip + {{(CHIP_W - 2) {1'b0}}, f3_step} - (f3_found ? CHIP_LEN : {CHIP_W{1'b0}});

  assign corr_rd_req = f3_req;
  assign corr_rd_addr = (bk_half ? HALF_WORDS : {GA_TRK_RAM_AW{1'b0}}) + {1'b0, f3_word};

  // Integration waiting for its sums
  reg  [            CW-1:0] int_chan;
  reg                       int_cfg;
  reg  [GA_TRK_EPOCH_W-1:0] int_epoch;

  wire                      lane_int_valid;
  wire [     ACC_ALL_W-1:0] lane_int_data;
  wire                      lane_last_valid;
  wire                      lane_last_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f3_chip        <= {CHIP_W{1'b0}};
      f3_epoch       <= {GA_TRK_EPOCH_W{1'b0}};
      f3_ms20        <= 5'd0;
      f3_len         <= {GA_TRK_LEN_W{1'b0}};
      f3_bp          <= {GA_TRK_BP_W{1'b0}};
      f3_armed       <= 1'b0;
      f3_pass        <= 1'b0;
      f3_cfg         <= CFG_NONE;
      f3_chip_ge     <= 1'b0;
      f3_chip_last   <= 1'b0;
      f3_first_epoch <= 1'b0;
      f3_ends        <= 1'b0;
      int_pend       <= 1'b0;
      int_chan       <= {CW{1'b0}};
      int_cfg        <= 1'b0;
      int_epoch      <= {GA_TRK_EPOCH_W{1'b0}};
    end else begin
      if (fr_start) begin
        f3_chip <= pf_ns_chip;
        f3_epoch <= pf_ns_epoch;
        f3_ms20 <= pf_ns_ms20;
        f3_len <= pf_ns_len;
        f3_bp <= pf_ns_bp;
        f3_armed <= pf_arm;
        f3_pass <= 1'b0;
        f3_cfg <= pf_cfg;
        f3_chip_ge <= (pf_ns_chip >= CHIP_LEN);
        f3_chip_last <= (pf_ns_chip == CHIP_LAST);
        f3_first_epoch <= (pf_ns_epoch == {GA_TRK_EPOCH_W{1'b1}});
        f3_ends <= (pf_ns_epoch != {GA_TRK_EPOCH_W{1'b1}}) && int_ends(
            start_ms20_next, pf_ns_bp, pf_ns_len
        );
      end else if (f3_fire) begin
        if (f3_event) begin
          f3_pass        <= 1'b1;
          f3_epoch       <= f3_epoch_next;
          f3_ms20        <= f3_ms20_next;
          f3_len         <= f3_len_next;
          f3_bp          <= f3_bp_next;
          f3_first_epoch <= 1'b0;
          f3_ends        <= int_ends(f3_ms20_after, f3_bp_next, f3_len_next);
          if (f3_cfg_hit) begin
            f3_armed <= 1'b0;
            f3_cfg   <= CFG_NONE;
          end
        end
        if (f3_done) begin
          f3_pass      <= 1'b0;
          f3_chip      <= f3_chip_next;
          f3_chip_ge   <= (f3_chip_next >= CHIP_LEN);
          f3_chip_last <= (f3_chip_next == CHIP_LAST);
        end
      end
      if (f3_fire && f3_tok_int) begin
        int_pend  <= 1'b1;
        int_chan  <= fr_chan;
        int_cfg   <= f3_cfg_hit;
        int_epoch <= f3_epoch_next;
      end else if (lane_int_valid) begin
        int_pend <= 1'b0;
      end
      if (corr_clear) begin
        f3_pass  <= 1'b0;
        int_pend <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Code generator
  // ---------------------------------------------------------------------------
  ga_trk_corr_code u_code (
      .clk        (clk),
      .rst_n      (rst_n),
      .code_load  (fr_start && (pf_act != ACT_START)),
      .code_start (fr_start && (pf_act == ACT_START)),
      .code_back2 (pf_ns_chip != CHIP_LEN),
      .code_g1_in (pf_ns_g1),
      .code_g2_in (pf_ns_g2),
      .code_adv   (f3_done),
      .code_step  (f3_step),
      .code_window(code_window),
      .code_g1    (code_g1),
      .code_g2    (code_g2)
  );

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  wire [ACC_ALL_W-1:0] lane_acc_rd_data;
  reg                  tl_bank;

  ga_trk_corr_lanes u_lanes (
      .clk             (clk),
      .rst_n           (rst_n),
      .lane_clear      (corr_clear),
      .lane_slot_load  (fr_start),
      .lane_code_hi    (pf_code_word[GA_TRK_WORD_W-1:GA_TRK_WORD_W-16]),
      .lane_carr_hi    (fr_carr_word[GA_TRK_WORD_W-1:GA_TRK_WORD_W-16]),
      .lane_dither_ofs (fr_ofs),
      .lane_spacing    (fr_spacing),
      .lane_adv        (f_adv),
      .lane_frac_hi    (f0_frac[GA_TRK_WORD_W-1:GA_TRK_WORD_W-16]),
      .lane_phase_hi   (f0_carr[GA_TRK_WORD_W-1:GA_TRK_WORD_W-16]),
      .lane_window     (code_window),
      .lane_hit        (lane_hit),
      .lane_tok_valid  (f3_fire && !corr_clear),
      .lane_tok_mask   (f3_mask),
      .lane_tok_bank   (fr_bank),
      .lane_tok_last   (f3_tok_last),
      .lane_tok_int    (f3_tok_int),
      .lane_tok_restart(f3_tok_restart),
      .lane_rd_data    (buf_rd_data),
      .lane_acc_wr_rows(pf_acc_rows),
      .lane_acc_wr_bank(~fr_bank),
      .lane_acc_wr_data(pf_acc_zero ? {GA_TRK_RAM_DW{1'b0}} : corr_ram_rdata),
      .lane_acc_rd_bank(tl_bank),
      .lane_acc_rd_data(lane_acc_rd_data),
      .lane_int_valid  (lane_int_valid),
      .lane_int_data   (lane_int_data),
      .lane_last_valid (lane_last_valid),
      .lane_last_bank  (lane_last_bank)
  );

  // Bank of each slot once its last word has been summed
  reg [1:0] drained;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained <= 2'b00;
    end else begin
      if (fr_start) begin
        drained[~fr_bank] <= 1'b0;
      end
      if (lane_last_valid) begin
        drained[lane_last_bank] <= 1'b1;
      end
      if (corr_clear) begin
        drained <= 2'b00;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot at the TIC word
  // ---------------------------------------------------------------------------
  reg  [ GA_TRK_WORD_W-1:0] snap_frac;
  reg  [       PHASE_W-1:0] snap_carr;
  reg  [        CHIP_W-1:0] snap_chip;
  reg  [GA_TRK_EPOCH_W-1:0] snap_epoch;

  wire [            WW-1:0] tic_word;

  assign tic_word = bk_tic_pos[POS_W-1:GA_TRK_LANE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_frac  <= {GA_TRK_WORD_W{1'b0}};
      snap_carr  <= {PHASE_W{1'b0}};
      snap_chip  <= {CHIP_W{1'b0}};
      snap_epoch <= {GA_TRK_EPOCH_W{1'b0}};
    end else begin
      if (fr_state == FR_RUN && fr_snap && f0_valid && f0_word == tic_word) begin
        snap_frac <= f0_frac;
        snap_carr <= f0_carr;
      end
      if (fr_state == FR_RUN && fr_snap && f3_valid && f3_word == tic_word && !f3_pass) begin
        snap_chip  <= f3_chip;
        snap_epoch <= f3_epoch;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Front sequence
  // ---------------------------------------------------------------------------
  wire fr_empty;
  wire fr_hand;
  wire fr_write;

  assign fr_empty = !f0_valid && !f1_valid && !f3_valid;
  assign fr_hand  = (fr_state == FR_HAND) && (tl_state == TL_IDLE);
  assign fr_write = (fr_act == ACT_RUN) || (fr_act == ACT_START);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_state <= FR_IDLE;
    end else begin
      case (fr_state)
        FR_IDLE: begin
          if (pf_take && pf_act != ACT_SKIP) begin
            fr_state <= fr_tokens ? FR_RUN : FR_HAND;
          end
        end
        FR_RUN: begin
          if (fr_empty) begin
            fr_state <= FR_HAND;
          end
        end
        FR_HAND: begin
          if (fr_hand) begin
            fr_state <= FR_IDLE;
          end
        end
        default: begin
          fr_state <= FR_IDLE;
        end
      endcase
      if (corr_clear) begin
        fr_state <= FR_IDLE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tail write-back and slot entries
  // ---------------------------------------------------------------------------
  reg  [            CW-1:0] tl_chan;
  reg  [               2:0] tl_act;
  reg                       tl_snap;
  reg  [               2:0] tl_row;
  reg  [               1:0] tl_mul_step;
  reg  [       FRONT_W-1:0] tl_front;
  reg  [    CODE_POS_W-1:0] tl_code_pos;
  reg  [       PHASE_W-1:0] tl_carr_pos;
  reg  [GA_TRK_EPOCH_W-1:0] tl_epoch;
  reg  [ GA_TRK_WORD_W-1:0] tl_code_word;
  reg  [ GA_TRK_WORD_W-1:0] tl_carr_word;

  wire                      tl_wb;
  wire [ GA_TRK_LANE_W-1:0] tic_lane;
  wire [             191:0] tl_rows_hi;
  wire                      tl_wrap;
  wire [    GA_TRK_G_W-1:0] tl_snap_chip;
  wire [GA_TRK_EPOCH_W-1:0] tl_snap_epoch;
  wire                      tl_cmd_push;
  wire                      tl_snap_push;

  assign tl_wb = (tl_act == ACT_RUN) || (tl_act == ACT_START);
  assign tic_lane = bk_tic_pos[GA_TRK_LANE_W-1:0];
  assign tl_rows_hi = {lane_acc_rd_data, 3'd0, tl_front};
  assign tl_ram_we = (tl_state == TL_WRITE) || (tl_state == TL_EARLY);
  assign tl_early = (tl_state == TL_EARLY) && (tl_row == 3'd0);

  // The free bank holds the previous slot's sums until they are written.
  assign tl_acc_busy = (tl_state == TL_MUL) || (tl_state == TL_DRAIN) || tl_ram_we;
  assign pf_acc_wait = (pf_act == ACT_START) && tl_acc_busy;
  assign pf_acc_zero = (pf_state == PF_INIT) && (pf_act == ACT_START) && !tl_acc_busy;

  // Sums of rows 2 to 4 into the free bank
  always @(*) begin
    pf_acc_rows = {3{pf_acc_zero}};
    if (pf_st_rd_d) begin
      case (pf_row_d)
        3'd2:    pf_acc_rows = 3'b001;
        3'd3:    pf_acc_rows = 3'b010;
        3'd4:    pf_acc_rows = 3'b100;
        default: pf_acc_rows = 3'b000;
      endcase
    end
  end
  assign tl_wrap = (tl_code_pos[CODE_POS_W-1:GA_TRK_WORD_W] >= CHIP_LEN);
  assign tl_snap_chip  = tl_code_pos[GA_TRK_WORD_W+GA_TRK_G_W-1:GA_TRK_WORD_W] -
      (tl_wrap ? CHIP_LEN[GA_TRK_G_W-1:0] : {GA_TRK_G_W{1'b0}});
  assign tl_snap_epoch = tl_epoch + {{(GA_TRK_EPOCH_W - 1) {1'b0}}, tl_wrap};
  assign tl_cmd_push = (tl_state == TL_CMD) && (tl_act != ACT_RUN) && out_free && !int_pend;
  assign tl_snap_push = (tl_state == TL_SNAP) && tl_snap && out_free && !int_pend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_state     <= TL_IDLE;
      tl_chan      <= {CW{1'b0}};
      tl_act       <= ACT_SKIP;
      tl_snap      <= 1'b0;
      tl_bank      <= 1'b0;
      tl_row       <= 3'd0;
      tl_mul_step  <= 2'd0;
      tl_front     <= {FRONT_W{1'b0}};
      tl_code_pos  <= {CODE_POS_W{1'b0}};
      tl_carr_pos  <= {PHASE_W{1'b0}};
      tl_epoch     <= {GA_TRK_EPOCH_W{1'b0}};
      tl_code_word <= {GA_TRK_WORD_W{1'b0}};
      tl_carr_word <= {GA_TRK_WORD_W{1'b0}};
    end else begin
      case (tl_state)
        TL_IDLE: begin
          if (fr_hand) begin
            tl_state     <= fr_write ? TL_EARLY : (fr_snap ? TL_MUL : TL_DRAIN);
            tl_chan      <= fr_chan;
            tl_act       <= fr_act;
            tl_snap      <= fr_snap;
            tl_bank      <= fr_bank;
            tl_row       <= 3'd0;
            tl_mul_step  <= 2'd0;
            tl_front     <= {f3_armed, f3_bp, f3_len, f3_ms20, code_g2, code_g1, f3_chip};
            tl_code_pos  <= {snap_chip, snap_frac};
            tl_carr_pos  <= snap_carr;
            tl_epoch     <= snap_epoch;
            tl_code_word <= fr_code_word;
            tl_carr_word <= fr_carr_word;
          end
        end
        // Rows 0 and 1 straight from the front, which waits for them
        TL_EARLY: begin
          tl_row <= tl_row + 1'b1;
          if (tl_row == 3'd1) begin
            tl_state <= tl_snap ? TL_MUL : TL_DRAIN;
          end
        end
        // Snapshot lane k times the words, one bit of k per step
        TL_MUL: begin
          tl_mul_step <= tl_mul_step + 1'b1;
          if (tic_lane[tl_mul_step]) begin
            tl_code_pos <= tl_code_pos + ({{CHIP_W{1'b0}}, tl_code_word} << tl_mul_step);
            tl_carr_pos <= tl_carr_pos +
                ({{GA_TRK_WORD_W{tl_carr_word[GA_TRK_WORD_W-1]}}, tl_carr_word} << tl_mul_step);
          end
          if (tl_mul_step == 2'd3) begin
            tl_state <= TL_DRAIN;
          end
        end
        TL_DRAIN: begin
          if (tl_act == ACT_LATE || drained[tl_bank]) begin
            tl_state <= tl_wb ? TL_WRITE : TL_CMD;
          end
        end
        TL_WRITE: begin
          tl_row <= tl_row + 1'b1;
          if (tl_row == LAST_ROW) begin
            tl_state <= TL_CMD;
          end
        end
        TL_CMD: begin
          if (tl_act == ACT_RUN || tl_cmd_push) begin
            tl_state <= TL_SNAP;
          end
        end
        TL_SNAP: begin
          if (!tl_snap || tl_snap_push) begin
            tl_state <= TL_IDLE;
          end
        end
        default: begin
          tl_state <= TL_IDLE;
        end
      endcase
      if (corr_clear) begin
        tl_state <= TL_IDLE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel state RAM
  // ---------------------------------------------------------------------------
  reg  [GA_TRK_RAM_DW-1:0] tl_wdata;

  wire [GA_TRK_RAM_AW-1:0] tl_base;
  wire [GA_TRK_RAM_AW-1:0] pf_base;

  // Row r of channel c at 5 c + r
  assign tl_base = {tl_chan, 2'b00} + {2'b00, tl_chan};
  assign pf_base = {pf_chan, 2'b00} + {2'b00, pf_chan};

  always @(*) begin
    case (tl_row)
      3'd0:    tl_wdata = f0_carr;
      3'd1:    tl_wdata = {f3_epoch, f0_frac};
      3'd2:    tl_wdata = tl_rows_hi[63:0];
      3'd3:    tl_wdata = tl_rows_hi[127:64];
      default: tl_wdata = tl_rows_hi[191:128];
    endcase
  end

  assign corr_ram_en    = tl_ram_we | pf_st_req;
  assign corr_ram_we    = tl_ram_we;
  assign corr_ram_addr  = tl_ram_we ? tl_base + {5'd0, tl_row} : pf_base + {5'd0, pf_row};
  assign corr_ram_wdata = tl_wdata;

  // ---------------------------------------------------------------------------
  // Queue register
  // ---------------------------------------------------------------------------
  reg [GA_TRK_QTYPE_W-1:0] out_type;
  reg [ GA_TRK_CHAN_W-1:0] out_chan;
  reg                      out_cfg;
  reg [GA_TRK_EPOCH_W-1:0] out_epoch;
  reg [GA_TRK_QDATA_W-1:0] out_data;

  reg [GA_TRK_QTYPE_W-1:0] tl_cmd_type;

  always @(*) begin
    case (tl_act)
      ACT_START: tl_cmd_type = GA_TRK_Q_START_DONE;
      ACT_STOP:  tl_cmd_type = GA_TRK_Q_STOP_DONE;
      default:   tl_cmd_type = GA_TRK_Q_LATE;
    endcase
  end

  assign out_int_load = lane_int_valid;
  assign out_set_load = (bk_state == BK_SET) && out_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_type  <= GA_TRK_Q_INT;
      out_chan  <= {GA_TRK_CHAN_W{1'b0}};
      out_cfg   <= 1'b0;
      out_epoch <= {GA_TRK_EPOCH_W{1'b0}};
      out_data  <= {GA_TRK_QDATA_W{1'b0}};
    end else begin
      if (out_int_load) begin
        out_valid <= 1'b1;
        out_type  <= GA_TRK_Q_INT;
        out_chan  <= int_chan;
        out_cfg   <= int_cfg;
        out_epoch <= int_epoch;
        out_data  <= {{(GA_TRK_QDATA_W - ACC_ALL_W) {1'b0}}, lane_int_data};
      end else if (tl_cmd_push) begin
        out_valid <= 1'b1;
        out_type  <= tl_cmd_type;
        out_chan  <= tl_chan;
        out_cfg   <= 1'b0;
        out_epoch <= {GA_TRK_EPOCH_W{1'b0}};
        out_data  <= {GA_TRK_QDATA_W{1'b0}};
      end else if (tl_snap_push) begin
        out_valid <= 1'b1;
        out_type <= GA_TRK_Q_SNAP;
        out_chan <= tl_chan;
        out_cfg <= 1'b0;
        out_epoch <= tl_snap_epoch;
        out_data <= {
          tl_snap_chip,
          tl_code_word,
          tl_carr_word,
          tl_carr_pos[PHASE_W-1:GA_TRK_WORD_W],
          tl_carr_pos[GA_TRK_WORD_W-1:0],
          tl_code_pos[GA_TRK_WORD_W-1:0]
        };
      end else if (out_set_load) begin
        out_valid <= 1'b1;
        out_type  <= GA_TRK_Q_SET_DONE;
        out_chan  <= {GA_TRK_CHAN_W{1'b0}};
        out_cfg   <= 1'b0;
        out_epoch <= {GA_TRK_EPOCH_W{1'b0}};
        out_data  <= {GA_TRK_QDATA_W{1'b0}};
      end else if (loop_q_ready) begin
        out_valid <= 1'b0;
      end
      if (corr_clear) begin
        out_valid <= 1'b0;
      end
    end
  end

  assign corr_q_valid = out_valid;
  assign corr_q_type  = out_type;
  assign corr_q_chan  = out_chan;
  assign corr_q_cfg   = out_cfg;
  assign corr_q_epoch = out_epoch;
  assign corr_q_data  = out_data;

endmodule
