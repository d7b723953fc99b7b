// =============================================================================
// ga_trk_corr.v : tracking correlator, units and lanes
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
  localparam integer ACC_ALL_W = 6 * GA_TRK_ACC_W;
  localparam integer WORD_W = GA_TRK_WORD_W;

  localparam [GA_TRK_CHIP_W-1:0] CHIP_LEN = 11'd1023;
  localparam [2:0] ACT_START = 3'd3;

  // ---------------------------------------------------------------------------
  // Bank clear
  // ---------------------------------------------------------------------------
  // An overrun abandons the block, and a disable also clears the dither
  // and the TIC.
  wire corr_clear;

  assign corr_clear = ~regs_enable | buf_ovr;

  // ---------------------------------------------------------------------------
  // Nets between the units
  // ---------------------------------------------------------------------------
  wire                 blk_half;
  wire                 blk_seek;
  wire                 blk_idle;
  wire                 blk_set_req;
  wire                 tic_hit;
  wire [         10:0] tic_pos;
  wire                 cmd_before;
  wire                 cmd_inside;
  wire [         10:0] cmd_pos;
  wire                 slots_done;
  wire                 sample_load;

  wire                 words_load;
  wire                 frac_load;
  wire                 row_load;
  wire [          2:0] row;
  wire                 start_setup;
  wire                 start_step;
  wire [          2:0] start_len;
  wire [          4:0] start_bp;
  wire [          9:0] start_g2;
  wire                 slot_go;
  wire [          2:0] slot_act;
  wire [          1:0] slot_cfg;
  wire                 slot_arm;
  wire                 slot_snap;

  wire                 front_adv;
  wire                 tok_valid;
  wire [         15:0] tok_mask;
  wire                 tok_last;
  wire                 tok_int;
  wire                 tok_restart;
  wire                 int_pend;
  wire                 int_cfg;
  wire                 front_empty;
  wire                 code_adv;
  wire [          1:0] code_step;
  wire [         63:0] front_carr;
  wire [   WORD_W-1:0] front_frac;
  wire                 f0_valid;
  wire [          6:0] f0_word;
  wire                 f3_valid;
  wire                 f3_pass;
  wire [         10:0] f3_chip;
  wire [         31:0] f3_epoch;
  wire [          4:0] f3_ms20;
  wire [          2:0] f3_len;
  wire [          4:0] f3_bp;
  wire                 f3_armed;

  wire [          3:0] code_window;
  wire [          9:0] code_g1;
  wire [          9:0] code_g2;

  wire [         15:0] lane_hit;
  wire [         17:0] lane_dither_ofs;
  wire [          4:0] lane_spacing;
  wire [          2:0] lane_acc_wr_rows;
  wire [         63:0] lane_acc_wr_data;
  wire [ACC_ALL_W-1:0] lane_acc_rd_data;
  wire                 lane_int_valid;
  wire [ACC_ALL_W-1:0] lane_int_data;
  wire                 lane_last_valid;

  wire                 snap_ready;
  wire [         31:0] snap_epoch;
  wire [          9:0] snap_chip;
  wire                 snap_stall;
  wire                 snap_wr;
  wire                 snap_wr_row;
  wire                 snap_load;
  wire                 snap_loaded;
  wire                 snap_step;
  wire                 snap_down;
  wire                 words_up;
  wire [         35:0] carr_scaled;
  wire [         35:0] code_scaled;
  wire [          1:0] frac_carry;

  wire                 q_free;
  wire                 q_set_load;
  wire                 cmd_push;
  wire [          2:0] cmd_type;
  wire [          1:0] cmd_op;
  wire                 snap_push;

  // ---------------------------------------------------------------------------
  // Block sequence and TIC
  // ---------------------------------------------------------------------------
  ga_trk_corr_tic #(
      .BLOCK_WORDS(BLOCK_WORDS)
  ) u_tic (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_enable    (regs_enable),
      .tic_clear      (corr_clear),
      .regs_tic       (regs_tic),
      .regs_tic_period(regs_tic_period),
      .regs_tic_arm   (regs_tic_arm),
      .buf_blk_valid  (buf_blk_valid),
      .buf_blk_half   (buf_blk_half),
      .buf_blk_start  (buf_blk_start),
      .tic_slots_done (slots_done),
      .tic_set_load   (q_set_load),
      .tic_last_taken (q_free),
      .tic_sample_load(sample_load),
      .tic_cmd_sample (loop_ctl_rdata[GA_TRK_CR_SAMPLE+:GA_TRK_COUNT_W]),
      .tic_busy       (corr_busy),
      .tic_half       (blk_half),
      .tic_seek       (blk_seek),
      .tic_idle       (blk_idle),
      .tic_set_req    (blk_set_req),
      .tic_hit        (tic_hit),
      .tic_pos        (tic_pos),
      .tic_cmd_before (cmd_before),
      .tic_cmd_inside (cmd_inside),
      .tic_cmd_pos    (cmd_pos)
  );

  // ---------------------------------------------------------------------------
  // Slot schedule
  // ---------------------------------------------------------------------------
  ga_trk_corr_slot #(
      .CHANNELS(CHANNELS)
  ) u_slot (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_enable     (regs_enable),
      .buf_ovr         (buf_ovr),
      .slot_clear      (corr_clear),
      .loop_live       (loop_live),
      .slot_seek       (blk_seek),
      .slot_blk_idle   (blk_idle),
      .slot_tic_hit    (tic_hit),
      .slot_tic_pos    (tic_pos),
      .slot_cmd_before (cmd_before),
      .slot_cmd_inside (cmd_inside),
      .slot_cmd_pos    (cmd_pos),
      .slot_done       (slots_done),
      .slot_sample_load(sample_load),
      .corr_ctl_req    (corr_ctl_req),
      .corr_ctl_addr   (corr_ctl_addr),
      .loop_ctl_gnt    (loop_ctl_gnt),
      .slot_ctl_param  (loop_ctl_rdata[GA_TRK_CR_OP+1:GA_TRK_CR_G2]),
      .corr_ram_en     (corr_ram_en),
      .corr_ram_we     (corr_ram_we),
      .corr_ram_addr   (corr_ram_addr),
      .corr_ram_wdata  (corr_ram_wdata),
      .corr_ram_rdata  (corr_ram_rdata),
      .slot_words_load (words_load),
      .slot_frac_load  (frac_load),
      .slot_row_load   (row_load),
      .slot_row        (row),
      .slot_start_setup(start_setup),
      .slot_start_step (start_step),
      .slot_words_up   (words_up),
      .slot_start_len  (start_len),
      .slot_start_bp   (start_bp),
      .slot_start_g2   (start_g2),
      .slot_go         (slot_go),
      .slot_act        (slot_act),
      .slot_cfg        (slot_cfg),
      .slot_arm        (slot_arm),
      .slot_snap       (slot_snap),
      .slot_front_empty(front_empty),
      .slot_int_pend   (int_pend),
      .slot_carr       (front_carr),
      .slot_frac       (front_frac),
      .slot_epoch      (f3_epoch),
      .slot_chip       (f3_chip),
      .slot_g1         (code_g1),
      .slot_g2         (code_g2),
      .slot_ms20       (f3_ms20),
      .slot_len        (f3_len),
      .slot_bp         (f3_bp),
      .slot_armed      (f3_armed),
      .lane_dither_ofs (lane_dither_ofs),
      .lane_spacing    (lane_spacing),
      .lane_acc_wr_rows(lane_acc_wr_rows),
      .lane_acc_wr_data(lane_acc_wr_data),
      .lane_acc_rd_data(lane_acc_rd_data),
      .lane_last_valid (lane_last_valid),
      .slot_snap_ready (snap_ready),
      .slot_snap_wr    (snap_wr),
      .slot_snap_wr_row(snap_wr_row),
      .slot_snap_load  (snap_load),
      .slot_snap_loaded(snap_loaded),
      .slot_q_free     (q_free),
      .slot_cmd_push   (cmd_push),
      .slot_cmd_type   (cmd_type),
      .slot_cmd_op     (cmd_op),
      .slot_snap_push  (snap_push)
  );

  // ---------------------------------------------------------------------------
  // Front stages
  // ---------------------------------------------------------------------------
  ga_trk_corr_front #(
      .BLOCK_WORDS(BLOCK_WORDS)
  ) u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .front_clear      (corr_clear),
      .front_words_load (words_load),
      .front_frac_load  (frac_load),
      .front_ctl_rdata  (loop_ctl_rdata),
      .front_row_load   (row_load),
      .front_row        (row),
      .front_row_rdata  (corr_ram_rdata),
      .front_start_setup(start_setup),
      .front_start_step (start_step),
      .front_start_len  (start_len),
      .front_start_bp   (start_bp),
      .front_stall      (snap_stall),
      .front_snap_load  (snap_load),
      .front_snap_step  (snap_step),
      .front_snap_down  (snap_down),
      .front_words_up   (words_up),
      .front_go         (slot_go),
      .front_act        (slot_act),
      .front_pos        (cmd_pos),
      .front_cfg        (slot_cfg),
      .front_arm        (slot_arm),
      .front_half       (blk_half),
      .buf_rd_gnt       (buf_rd_gnt),
      .corr_rd_req      (corr_rd_req),
      .corr_rd_addr     (corr_rd_addr),
      .front_q_busy     (corr_q_valid),
      .lane_int_valid   (lane_int_valid),
      .lane_hit         (lane_hit),
      .front_adv        (front_adv),
      .front_tok_valid  (tok_valid),
      .front_tok_mask   (tok_mask),
      .front_tok_last   (tok_last),
      .front_tok_int    (tok_int),
      .front_tok_restart(tok_restart),
      .front_int_pend   (int_pend),
      .front_int_cfg    (int_cfg),
      .front_empty      (front_empty),
      .front_code_adv   (code_adv),
      .front_code_step  (code_step),
      .front_frac_carry (frac_carry),
      .front_carr_scaled(carr_scaled),
      .front_code_scaled(code_scaled),
      .front_carr       (front_carr),
      .front_frac       (front_frac),
      .front_f0_valid   (f0_valid),
      .front_f0_word    (f0_word),
      .front_f3_valid   (f3_valid),
      .front_f3_pass    (f3_pass),
      .front_chip       (f3_chip),
      .front_epoch      (f3_epoch),
      .front_ms20       (f3_ms20),
      .front_len        (f3_len),
      .front_bp         (f3_bp),
      .front_armed      (f3_armed)
  );

  // ---------------------------------------------------------------------------
  // Code generator
  // ---------------------------------------------------------------------------
  wire code_load;
  wire code_start;

  assign code_load  = row_load && (row == 3'd2);
  assign code_start = slot_go && (slot_act == ACT_START);

  ga_trk_corr_code u_code (
      .clk        (clk),
      .rst_n      (rst_n),
      .code_load  (code_load),
      .code_start (code_start),
      .code_back2 (f3_chip != CHIP_LEN),
      .code_g1_in (corr_ram_rdata[20:11]),
      .code_g2_in (code_start ? start_g2 : corr_ram_rdata[30:21]),
      .code_adv   (code_adv),
      .code_step  (code_step),
      .code_window(code_window),
      .code_g1    (code_g1),
      .code_g2    (code_g2)
  );

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  ga_trk_corr_lanes u_lanes (
      .clk             (clk),
      .rst_n           (rst_n),
      .lane_clear      (corr_clear),
      .lane_slot_load  (slot_go),
      .lane_code_hi    (code_scaled[35:20]),
      .lane_carr_hi    (carr_scaled[35:20]),
      .lane_dither_ofs (lane_dither_ofs),
      .lane_spacing    (lane_spacing),
      .lane_adv        (front_adv),
      .lane_frac_hi    (front_frac[WORD_W-1:WORD_W-16]),
      .lane_phase_hi   (front_carr[WORD_W-1:WORD_W-16]),
      .lane_window     (code_window),
      .lane_hit        (lane_hit),
      .lane_tok_valid  (tok_valid),
      .lane_tok_mask   (tok_mask),
      .lane_tok_last   (tok_last),
      .lane_tok_int    (tok_int),
      .lane_tok_restart(tok_restart),
      .lane_rd_data    (buf_rd_data),
      .lane_acc_wr_rows(lane_acc_wr_rows),
      .lane_acc_wr_data(lane_acc_wr_data),
      .lane_acc_rd_data(lane_acc_rd_data),
      .lane_int_valid  (lane_int_valid),
      .lane_int_data   (lane_int_data),
      .lane_last_valid (lane_last_valid)
  );

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------
  ga_trk_corr_snap u_snap (
      .clk            (clk),
      .rst_n          (rst_n),
      .snap_clear     (corr_clear),
      .snap_go        (slot_go),
      .snap_on        (slot_snap),
      .snap_tic_pos   (tic_pos),
      .snap_f0_valid  (f0_valid),
      .snap_f0_word   (f0_word),
      .snap_f3_valid  (f3_valid),
      .snap_f3_word   (corr_rd_addr[6:0]),
      .snap_f3_pass   (f3_pass),
      .snap_f3_chip   (f3_chip),
      .snap_f3_epoch  (f3_epoch),
      .snap_frac_carry(frac_carry),
      .snap_stall     (snap_stall),
      .snap_wr        (snap_wr),
      .snap_wr_row    (snap_wr_row),
      .snap_loaded    (snap_loaded),
      .snap_step      (snap_step),
      .snap_down      (snap_down),
      .snap_ready     (snap_ready),
      .snap_epoch     (snap_epoch),
      .snap_chip      (snap_chip)
  );

  // ---------------------------------------------------------------------------
  // Queue register
  // ---------------------------------------------------------------------------
  ga_trk_corr_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .q_clear     (corr_clear),
      .q_chan      (corr_ctl_addr[7:2]),
      .q_int_load  (lane_int_valid),
      .q_int_cfg   (int_cfg),
      .q_int_epoch (f3_epoch),
      .q_snap_epoch(snap_epoch),
      .q_int_data  (lane_int_data),
      .q_cmd_push  (cmd_push),
      .q_cmd_type  (cmd_type),
      .q_cmd_op    (cmd_op),
      .q_snap_push (snap_push),
      .q_snap_data ({snap_chip, code_scaled[31:0], carr_scaled[31:0], front_carr, front_frac}),
      .q_set_req   (blk_set_req),
      .q_set_load  (q_set_load),
      .q_free      (q_free),
      .loop_q_ready(loop_q_ready),
      .corr_q_valid(corr_q_valid),
      .corr_q_type (corr_q_type),
      .corr_q_chan (corr_q_chan),
      .corr_q_cfg  (corr_q_cfg),
      .corr_q_epoch(corr_q_epoch),
      .corr_q_data (corr_q_data)
  );

endmodule
