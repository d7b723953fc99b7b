// =============================================================================
// ga_trk_corr_slot.v : slot schedule, row streaming and write-back
// =============================================================================

module ga_trk_corr_slot #(
    parameter integer CHANNELS = 48
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                regs_enable,
    input  wire                buf_ovr,
    input  wire                slot_clear,
    input  wire [CHANNELS-1:0] loop_live,
    // block
    input  wire                slot_seek,
    input  wire                slot_blk_idle,
    input  wire                slot_tic_hit,
    input  wire [        10:0] slot_tic_pos,
    input  wire                slot_cmd_before,
    input  wire                slot_cmd_inside,
    input  wire [        10:0] slot_cmd_pos,
    output wire                slot_done,
    output wire                slot_sample_load,
    // control rows
    output wire                corr_ctl_req,
    output wire [         7:0] corr_ctl_addr,
    input  wire                loop_ctl_gnt,
    input  wire [        24:0] slot_ctl_param,
    // channel state RAM
    output wire                corr_ram_en,
    output wire                corr_ram_we,
    output wire [         7:0] corr_ram_addr,
    output wire [        63:0] corr_ram_wdata,
    input  wire [        63:0] corr_ram_rdata,
    // front
    output wire                slot_words_load,
    output wire                slot_frac_load,
    output wire                slot_row_load,
    output wire [         2:0] slot_row,
    output wire                slot_start_setup,
    output wire                slot_start_step,
    output wire                slot_words_up,
    output wire [         2:0] slot_start_len,
    output wire [         4:0] slot_start_bp,
    output wire [         9:0] slot_start_g2,
    output wire                slot_go,
    output wire [         2:0] slot_act,
    output wire [         1:0] slot_cfg,
    output wire                slot_arm,
    output wire                slot_snap,
    input  wire                slot_front_empty,
    input  wire                slot_int_pend,
    // write-back fields
    input  wire [        63:0] slot_carr,
    input  wire [        31:0] slot_frac,
    input  wire [        31:0] slot_epoch,
    input  wire [        10:0] slot_chip,
    input  wire [         9:0] slot_g1,
    input  wire [         9:0] slot_g2,
    input  wire [         4:0] slot_ms20,
    input  wire [         2:0] slot_len,
    input  wire [         4:0] slot_bp,
    input  wire                slot_armed,
    // lanes
    output wire [        17:0] lane_dither_ofs,
    output wire [         4:0] lane_spacing,
    output wire [         2:0] lane_acc_wr_rows,
    output wire [        63:0] lane_acc_wr_data,
    input  wire [       143:0] lane_acc_rd_data,
    input  wire                lane_last_valid,
    // queue
    input  wire                slot_snap_ready,
    input  wire                slot_snap_wr,
    input  wire                slot_snap_wr_row,
    output wire                slot_snap_load,
    output wire                slot_snap_loaded,
    input  wire                slot_q_free,
    output wire                slot_cmd_push,
    output wire [         2:0] slot_cmd_type,
    output wire [         1:0] slot_cmd_op,
    output wire                slot_snap_push
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer CW = GA_TRK_CHAN_W;
  localparam integer PARAM_LSB = GA_TRK_CR_G2;
  localparam integer POS_W = 7 + GA_TRK_LANE_W;
  localparam integer DITHER_W = GA_TRK_DITHER_W;
  localparam integer WORD_W = GA_TRK_WORD_W;
  localparam integer LAST_CHAN_I = CHANNELS - 1;

  localparam [CW-1:0] LAST_CHAN = LAST_CHAN_I[CW-1:0];
  localparam [17:0] OFS_CHIP = 18'h10000;
  localparam integer SPARE_I = 5 * CHANNELS;
  localparam [GA_TRK_RAM_AW-1:0] SPARE_BASE = SPARE_I[GA_TRK_RAM_AW-1:0];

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

  // Slot states
  localparam [3:0] SL_IDLE = 4'd0;
  localparam [3:0] SL_SLOT = 4'd1;
  localparam [3:0] SL_CTL = 4'd2;
  localparam [3:0] SL_CTL_WAIT = 4'd3;
  localparam [3:0] SL_STATE = 4'd4;
  localparam [3:0] SL_DECIDE = 4'd5;
  localparam [3:0] SL_INIT = 4'd6;
  localparam [3:0] SL_GO = 4'd7;
  localparam [3:0] SL_RUN = 4'd8;
  localparam [3:0] SL_DRAIN = 4'd9;
  localparam [3:0] SL_WRITE = 4'd10;
  localparam [3:0] SL_PUSH = 4'd11;
  localparam [3:0] SL_DONE = 4'd12;

  // ---------------------------------------------------------------------------
  // Dither
  // ---------------------------------------------------------------------------
  function automatic [WORD_W-1:0] lfsr_step12;
    input [WORD_W-1:0] state;
    integer i;
    reg [WORD_W-1:0] s;
    begin
      s = state;
      for (i = 0; i < GA_TRK_LFSR_STEPS; i = i + 1) begin
        s = (s >> 1) ^ (s[0] ? GA_TRK_LFSR_MASK : {WORD_W{1'b0}});
      end
      lfsr_step12 = s;
    end
  endfunction

  reg  [         3:0] sl_state;
  reg  [  WORD_W-1:0] lfsr;
  reg  [DITHER_W-1:0] dither;

  wire [  WORD_W-1:0] lfsr_next;

  assign lfsr_next = lfsr_step12(lfsr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr <= GA_TRK_LFSR_SEED;
    end else if (!regs_enable) begin
      lfsr <= GA_TRK_LFSR_SEED;
    end else if (sl_state == SL_SLOT && !buf_ovr) begin
      lfsr <= lfsr_next;
    end
  end

  // d = (state mod 4096) - 2048 plus one chip, so the sums stay positive
  assign lane_dither_ofs = {{7{~dither[DITHER_W-1]}}, dither[DITHER_W-2:0]} + OFS_CHIP;

  // ---------------------------------------------------------------------------
  // Slot registers
  // ---------------------------------------------------------------------------
  reg  [     CW-1:0] chan;
  reg  [        1:0] ctl_row;
  reg                ctl_rd_d;
  reg                sample_d;
  reg  [        1:0] ctl_row_d;
  reg  [        2:0] ram_row;
  reg                st_rd_d;
  reg  [        2:0] st_row_d;
  reg                snap_rd_d;
  reg  [        1:0] snap_rd_row;
  reg  [        9:0] ctl_g2;
  reg  [        2:0] ctl_len;
  reg  [        4:0] ctl_bp;
  reg  [        4:0] ctl_spacing;
  reg  [        1:0] ctl_op;
  reg  [        2:0] act;
  reg  [        1:0] cfg;
  reg                arm;
  reg                snap;
  reg  [        3:0] init_count;
  reg                drained;
  reg                cmd_done;
  reg                snap_done;

  reg  [        2:0] act_next;
  reg  [        1:0] cfg_next;
  reg                arm_next;

  wire [(1<<CW)-1:0] live;
  wire               cmd_before;
  wire               cmd_inside;
  wire [  POS_W-1:0] pos;
  wire               ctl_req;
  wire               ctl_fire;
  wire               ram_read;
  wire               ram_write;
  wire               snap_rd;
  wire               rows_written;
  wire               write_back;
  wire               cmd_need;
  wire               tail;
  wire               cmd_push;
  wire               snap_push;
  wire               tail_done;
  wire               last_chan;
  wire               snap_next;

  assign live = {{((1 << CW) - CHANNELS) {1'b0}}, loop_live};
  assign cmd_before = slot_cmd_before;
  assign cmd_inside = slot_cmd_inside;
  assign pos = slot_cmd_pos;
  // Row 0 is asked for only while the channel is live, so a slot whose
  // channel stops while the interlock holds it reads nothing. Rows 1 and 2
  // follow row 0 of the same slot.
  assign ctl_req = (((sl_state == SL_SLOT) || ((sl_state == SL_CTL) && (ctl_row == 2'd0))) &&
      live[chan]) || ((sl_state == SL_CTL) && (ctl_row != 2'd0));
  assign ctl_fire = ctl_req && loop_ctl_gnt;
  assign write_back = (act == ACT_RUN) || (act == ACT_START);
  assign ram_read = (sl_state == SL_STATE);
  assign rows_written = !write_back || (ram_row == 3'd2);
  assign snap_rd = (sl_state == SL_DRAIN) && snap && rows_written && !snap_rd_row[1];
  assign ram_write  = ((sl_state == SL_DRAIN) && write_back && (ram_row < 3'd2)) ||
      (sl_state == SL_WRITE);
  assign last_chan = (chan == LAST_CHAN);

  // Entries of the slot once its sums are through the lanes
  assign cmd_need = (act != ACT_RUN);
  assign tail = (sl_state == SL_DRAIN) || (sl_state == SL_WRITE) || (sl_state == SL_PUSH);
  assign cmd_push   = tail && cmd_need && !cmd_done && (drained || act == ACT_LATE) &&
      slot_q_free && !slot_int_pend;
  assign snap_push  = tail && snap && !snap_done && (cmd_done || !cmd_need) &&
      slot_snap_ready && slot_q_free && !slot_int_pend;
  assign tail_done = (cmd_done || !cmd_need) && (snap_done || !snap);
  assign snap_next  = slot_tic_hit && ((act != ACT_START) || (slot_tic_pos >= pos)) &&
      ((act != ACT_STOP) || (slot_tic_pos < pos));

  // Command at its sample
  always @(*) begin
    act_next = ACT_RUN;
    cfg_next = CFG_NONE;
    arm_next = 1'b0;
    case (ctl_op)
      GA_TRK_OP_START: begin
        act_next = cmd_before ? ACT_LATE : (cmd_inside ? ACT_START : ACT_SKIP);
      end
      GA_TRK_OP_STOP: begin
        act_next = cmd_before ? ACT_LATE : (cmd_inside ? ACT_STOP : ACT_RUN);
      end
      GA_TRK_OP_CONFIG: begin
        if (slot_armed) begin
          cfg_next = cmd_inside ? CFG_AT : CFG_ANY;
          arm_next = 1'b1;
        end else if (cmd_before) begin
          act_next = ACT_LATE;
        end else if (cmd_inside) begin
          cfg_next = CFG_AT;
          arm_next = 1'b1;
        end
      end
      default: begin
        act_next = ACT_RUN;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Slot sequence
  // ---------------------------------------------------------------------------
  // A slot reads its control rows, streams its state rows into the front
  // and the lanes, runs its words, writes every row back and sends its
  // entries.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_state    <= SL_IDLE;
      chan        <= {CW{1'b0}};
      ctl_row     <= 2'd0;
      ctl_rd_d    <= 1'b0;
      sample_d    <= 1'b0;
      ctl_row_d   <= 2'd0;
      ram_row     <= 3'd0;
      st_rd_d     <= 1'b0;
      st_row_d    <= 3'd0;
      snap_rd_d   <= 1'b0;
      snap_rd_row <= 2'd0;
      ctl_g2      <= 10'd0;
      ctl_len     <= 3'd0;
      ctl_bp      <= 5'd0;
      ctl_spacing <= 5'd0;
      ctl_op      <= GA_TRK_OP_NONE;
      act         <= ACT_SKIP;
      cfg         <= CFG_NONE;
      arm         <= 1'b0;
      snap        <= 1'b0;
      init_count  <= 4'd0;
      drained     <= 1'b0;
      cmd_done    <= 1'b0;
      snap_done   <= 1'b0;
      dither      <= {DITHER_W{1'b0}};
    end else begin
      ctl_rd_d  <= ctl_fire;
      sample_d  <= ctl_rd_d && (ctl_row_d == 2'd2);
      st_rd_d   <= ram_read;
      snap_rd_d <= snap_rd;
      if (snap_rd) begin
        st_row_d    <= {2'b00, snap_rd_row[0]};
        snap_rd_row <= snap_rd_row + 1'b1;
      end
      if (ctl_fire) begin
        ctl_row_d <= ctl_row;
      end
      if (ram_read) begin
        st_row_d <= ram_row;
      end

      // Registered RAM outputs
      if (ctl_rd_d && ctl_row_d == 2'd1) begin
        ctl_g2      <= slot_ctl_param[GA_TRK_CR_G2-PARAM_LSB+:GA_TRK_G_W];
        ctl_len     <= slot_ctl_param[GA_TRK_CR_LEN-PARAM_LSB+:GA_TRK_LEN_W];
        ctl_bp      <= slot_ctl_param[GA_TRK_CR_BP-PARAM_LSB+:GA_TRK_BP_W];
        ctl_spacing <= slot_ctl_param[GA_TRK_CR_SPACING-PARAM_LSB+:GA_TRK_SPACING_W];
        ctl_op      <= slot_ctl_param[GA_TRK_CR_OP-PARAM_LSB+:GA_TRK_OP_W];
      end
      if (lane_last_valid) begin
        drained <= 1'b1;
      end
      if (cmd_push) begin
        cmd_done <= 1'b1;
      end
      if (snap_push) begin
        snap_done <= 1'b1;
      end

      case (sl_state)
        SL_IDLE: begin
          if (slot_seek) begin
            sl_state <= SL_SLOT;
            chan     <= {CW{1'b0}};
          end
        end
        SL_SLOT: begin
          dither    <= lfsr_next[DITHER_W-1:0];
          act       <= ACT_SKIP;
          snap      <= 1'b0;
          cmd_done  <= 1'b0;
          snap_done <= 1'b0;
          if (live[chan]) begin
            sl_state <= SL_CTL;
            if (loop_ctl_gnt) begin
              ctl_row <= 2'd1;
            end
          end else if (last_chan) begin
            sl_state <= SL_DONE;
          end else begin
            chan <= chan + 1'b1;
          end
        end
        SL_CTL: begin
          if ((ctl_row == 2'd0) && !live[chan]) begin
            sl_state <= last_chan ? SL_DONE : SL_SLOT;
            if (!last_chan) begin
              chan <= chan + 1'b1;
            end
          end else if (loop_ctl_gnt) begin
            ctl_row <= ctl_row + 1'b1;
            if (ctl_row == 2'd2) begin
              ctl_row  <= 2'd0;
              sl_state <= SL_CTL_WAIT;
            end
          end
        end
        SL_CTL_WAIT: begin
          ram_row <= 3'd0;
          if (ctl_op != GA_TRK_OP_START) begin
            sl_state <= SL_STATE;
          end else if (sample_d) begin
            sl_state <= SL_DECIDE;
          end
        end
        // The arm bit of row 2 is in the front by the last read.
        SL_STATE: begin
          ram_row <= ram_row + 1'b1;
          if (ram_row == 3'd4) begin
            act      <= act_next;
            cfg      <= cfg_next;
            arm      <= arm_next;
            sl_state <= (act_next == ACT_LATE) ? SL_PUSH : SL_GO;
          end
        end
        SL_DECIDE: begin
          act        <= act_next;
          cfg        <= cfg_next;
          arm        <= arm_next;
          init_count <= 4'd0;
          case (act_next)
            ACT_START: sl_state <= SL_INIT;
            ACT_LATE:  sl_state <= SL_PUSH;
            ACT_SKIP:  sl_state <= last_chan ? SL_DONE : SL_SLOT;
            default:   sl_state <= SL_GO;
          endcase
          if (act_next == ACT_SKIP && !last_chan) begin
            chan <= chan + 1'b1;
          end
        end
        SL_INIT: begin
          if (init_count != pos[GA_TRK_LANE_W-1:0]) begin
            init_count <= init_count + 1'b1;
          end else begin
            sl_state <= SL_GO;
          end
        end
        SL_GO: begin
          snap_rd_row <= 2'd0;
          snap        <= snap_next;
          drained     <= 1'b0;
          sl_state    <= SL_RUN;
        end
        SL_RUN: begin
          ram_row <= 3'd0;
          if (slot_front_empty) begin
            sl_state <= SL_DRAIN;
          end
        end
        SL_DRAIN: begin
          if (ram_write) begin
            ram_row <= ram_row + 1'b1;
          end
          if (drained && rows_written && (!snap || snap_rd_row[1])) begin
            sl_state <= write_back ? SL_WRITE : SL_PUSH;
          end
        end
        SL_WRITE: begin
          ram_row <= ram_row + 1'b1;
          if (ram_row == 3'd4) begin
            sl_state <= SL_PUSH;
            if (tail_done) begin
              sl_state <= last_chan ? SL_DONE : SL_SLOT;
              if (!last_chan) begin
                chan <= chan + 1'b1;
              end
            end
          end
        end
        SL_PUSH: begin
          if (tail_done) begin
            sl_state <= last_chan ? SL_DONE : SL_SLOT;
            if (!last_chan) begin
              chan <= chan + 1'b1;
            end
          end
        end
        SL_DONE: begin
          if (slot_blk_idle) begin
            sl_state <= SL_IDLE;
          end
        end
        default: begin
          sl_state <= SL_IDLE;
        end
      endcase
      if (slot_clear) begin
        sl_state  <= SL_IDLE;
        ctl_row   <= 2'd0;
        ctl_rd_d  <= 1'b0;
        sample_d  <= 1'b0;
        st_rd_d   <= 1'b0;
        snap_rd_d <= 1'b0;
      end
    end
  end

  assign slot_done = (sl_state == SL_DONE) && !slot_int_pend;
  assign slot_sample_load = ctl_rd_d && (ctl_row_d == 2'd2);

  // ---------------------------------------------------------------------------
  // Control rows
  // ---------------------------------------------------------------------------
  assign corr_ctl_req = ctl_req;
  assign corr_ctl_addr = {chan, ctl_row};

  // ---------------------------------------------------------------------------
  // Channel state RAM
  // ---------------------------------------------------------------------------
  // Row r of channel c at 5 c + r. Row 2 holds the front fields below the
  // first 16 bits of the sums, so it is written once the lanes are drained.
  reg  [GA_TRK_RAM_DW-1:0] wdata;

  wire                     spare;
  wire [              2:0] row_sel;
  wire [GA_TRK_RAM_AW-1:0] base;

  // The lane-0 phases of the TIC word go to two spare rows after the last
  // channel, in the format of rows 0 and 1.
  assign spare = slot_snap_wr || snap_rd;
  assign row_sel = slot_snap_wr ? {2'b00, slot_snap_wr_row} :
      (snap_rd ? {2'b00, snap_rd_row[0]} : ram_row);
  assign base = spare ? SPARE_BASE : {chan, 2'b00} + {2'b00, chan};

  always @(*) begin
    case (row_sel)
      3'd0: wdata = slot_carr;
      3'd1: wdata = {slot_epoch, slot_frac};
      3'd2: begin
        wdata = {
          lane_acc_rd_data[15:0],
          3'd0,
          slot_armed,
          slot_bp,
          slot_len,
          slot_ms20,
          slot_g2,
          slot_g1,
          slot_chip
        };
      end
      3'd3:    wdata = lane_acc_rd_data[79:16];
      default: wdata = lane_acc_rd_data[143:80];
    endcase
  end

  assign corr_ram_en    = ram_read | ram_write | slot_snap_wr | snap_rd;
  assign corr_ram_we    = ram_write | slot_snap_wr;
  assign corr_ram_addr  = base + {5'd0, row_sel};
  assign corr_ram_wdata = wdata;

  // ---------------------------------------------------------------------------
  // Front and lanes
  // ---------------------------------------------------------------------------
  wire start_setup;

  // A START zeroes the sums in the cycle it sets the start state.
  assign start_setup = (sl_state == SL_DECIDE) && (ctl_op == GA_TRK_OP_START);

  assign slot_words_load = ctl_rd_d && (ctl_row_d == 2'd0);
  assign slot_frac_load = ctl_rd_d && (ctl_row_d == 2'd1);
  assign slot_row_load = st_rd_d;
  assign slot_snap_load = snap_rd_d;
  assign slot_snap_loaded = snap_rd_d && (st_row_d == 3'd1);
  assign slot_row = st_row_d;
  assign slot_start_setup = start_setup;
  assign slot_start_step = (sl_state == SL_INIT) && (init_count != pos[GA_TRK_LANE_W-1:0]);
  assign slot_words_up = ((sl_state == SL_STATE) && (ram_row == 3'd0)) ||
      ((sl_state == SL_INIT) && (init_count == pos[GA_TRK_LANE_W-1:0]));
  assign slot_start_len = ctl_len;
  assign slot_start_bp = ctl_bp;
  assign slot_start_g2 = ctl_g2;
  assign slot_go = (sl_state == SL_GO);
  assign slot_act = act;
  assign slot_cfg = cfg;
  assign slot_arm = arm;
  assign slot_snap = snap;

  assign lane_spacing = ctl_spacing;
  assign lane_acc_wr_rows = st_rd_d ? {st_row_d == 3'd4, st_row_d == 3'd3, st_row_d == 3'd2} :
      {3{start_setup}};
  assign lane_acc_wr_data = start_setup ? {GA_TRK_RAM_DW{1'b0}} : corr_ram_rdata;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  assign slot_cmd_push = cmd_push;
  assign slot_cmd_type  = (act == ACT_START) ? GA_TRK_Q_START_DONE :
      ((act == ACT_STOP) ? GA_TRK_Q_STOP_DONE : GA_TRK_Q_LATE);
  assign slot_cmd_op = ctl_op;
  assign slot_snap_push = snap_push;

endmodule
