// =============================================================================
// ga_trk.v : 48-channel tracking correlator bank
// =============================================================================

module ga_trk #(
    parameter integer CHANNELS    = 48,
    parameter integer BLOCK_WORDS = 128
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fe_valid,
    input  wire [ 1:0] fe_i,
    input  wire [ 1:0] fe_q,
    input  wire [47:0] fe_count,
    input  wire [13:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  wire rst_sync_n;

  ga_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Unit interconnect
  // ---------------------------------------------------------------------------
  // Registers
  wire                        regs_enable;
  wire [  GA_TRK_COUNT_W-1:0] regs_tic;
  wire [   GA_TRK_WORD_W-1:0] regs_tic_period;
  wire                        regs_tic_arm;
  wire [   GA_TRK_WORD_W-1:0] regs_if_word;
  wire                        regs_cmd_valid;
  wire [     GA_TRK_OP_W-1:0] regs_cmd_op;
  wire [   GA_TRK_CHAN_W-1:0] regs_cmd_chan;
  wire [  GA_TRK_COUNT_W-1:0] regs_cmd_sample;
  wire [   GA_TRK_WORD_W-1:0] regs_cmd_carr;
  wire [   GA_TRK_WORD_W-1:0] regs_cmd_code;
  wire [   GA_TRK_WORD_W-1:0] regs_cmd_frac;
  wire [      GA_TRK_G_W-1:0] regs_cmd_g2;
  wire [    GA_TRK_LEN_W-1:0] regs_cmd_len;
  wire [     GA_TRK_BP_W-1:0] regs_cmd_bp;
  wire [    GA_TRK_SET_W-1:0] regs_cmd_pull;
  wire [    GA_TRK_SET_W-1:0] regs_cmd_track;
  wire                        regs_cf_req;
  wire                        regs_cf_we;
  wire [GA_TRK_CF_ADDR_W-1:0] regs_cf_addr;
  wire [GA_TRK_CF_DATA_W-1:0] regs_cf_wdata;
  wire                        regs_out_ready;
  wire [   GA_TRK_CHAN_W-1:0] regs_st_chan;
  wire                        regs_ram_en;
  wire                        regs_ram_we;
  wire [   GA_TRK_RAM_AW-1:0] regs_ram_addr;
  wire [   GA_TRK_RAM_DW-1:0] regs_ram_wdata;
  wire [   GA_TRK_RAM_DW-1:0] regs_ram_rdata;

  // Block buffer
  wire                        buf_blk_valid;
  wire                        buf_blk_half;
  wire [  GA_TRK_COUNT_W-1:0] buf_blk_start;
  wire                        buf_rd_gnt;
  wire [   GA_TRK_RAM_DW-1:0] buf_rd_data;
  wire                        buf_ovr;
  wire                        buf_halted;
  wire                        buf_ram_en;
  wire                        buf_ram_we;
  wire [   GA_TRK_RAM_AW-1:0] buf_ram_addr;
  wire [   GA_TRK_RAM_DW-1:0] buf_ram_wdata;
  wire [   GA_TRK_RAM_DW-1:0] buf_ram_rdata;

  // Correlator
  wire                        corr_busy;
  wire                        corr_rd_req;
  wire [   GA_TRK_RAM_AW-1:0] corr_rd_addr;
  wire                        corr_ctl_req;
  wire [   GA_TRK_RAM_AW-1:0] corr_ctl_addr;
  wire                        corr_q_valid;
  wire [  GA_TRK_QTYPE_W-1:0] corr_q_type;
  wire [   GA_TRK_CHAN_W-1:0] corr_q_chan;
  wire                        corr_q_cfg;
  wire [  GA_TRK_EPOCH_W-1:0] corr_q_epoch;
  wire [  GA_TRK_QDATA_W-1:0] corr_q_data;
  wire                        corr_ram_en;
  wire                        corr_ram_we;
  wire [   GA_TRK_RAM_AW-1:0] corr_ram_addr;
  wire [   GA_TRK_RAM_DW-1:0] corr_ram_wdata;
  wire [   GA_TRK_RAM_DW-1:0] corr_ram_rdata;

  // Loop engine
  wire [        CHANNELS-1:0] loop_live;
  wire                        loop_ctl_gnt;
  wire [   GA_TRK_RAM_DW-1:0] loop_ctl_rdata;
  wire                        loop_q_ready;
  wire                        loop_cmd_ready;
  wire                        loop_err_valid;
  wire [     GA_TRK_OP_W-1:0] loop_err_code;
  wire [   GA_TRK_CHAN_W-1:0] loop_err_chan;
  wire                        loop_cf_gnt;
  wire [GA_TRK_CF_DATA_W-1:0] loop_cf_rdata;
  wire                        loop_out_valid;
  wire [  GA_TRK_OTYPE_W-1:0] loop_out_type;
  wire [   GA_TRK_CHAN_W-1:0] loop_out_chan;
  wire [    GA_TRK_ROW_W-1:0] loop_out_row;
  wire [   GA_TRK_RAM_DW-1:0] loop_out_data;
  wire [ GA_TRK_STATUS_W-1:0] loop_st_data;
  wire                        loop_busy;
  wire                        loop_ctl_ram_en;
  wire                        loop_ctl_ram_we;
  wire [   GA_TRK_RAM_AW-1:0] loop_ctl_ram_addr;
  wire [   GA_TRK_RAM_DW-1:0] loop_ctl_ram_wdata;
  wire [   GA_TRK_RAM_DW-1:0] loop_ctl_ram_rdata;
  wire                        loop_st_ram_en;
  wire                        loop_st_ram_we;
  wire [   GA_TRK_RAM_AW-1:0] loop_st_ram_addr;
  wire [   GA_TRK_RAM_DW-1:0] loop_st_ram_wdata;
  wire [   GA_TRK_RAM_DW-1:0] loop_st_ram_rdata;

  // ---------------------------------------------------------------------------
  // Block buffer
  // ---------------------------------------------------------------------------
  ga_trk_buf #(
      .BLOCK_WORDS(BLOCK_WORDS)
  ) u_buf (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .regs_enable  (regs_enable),
      .fe_valid     (fe_valid),
      .fe_i         (fe_i),
      .fe_q         (fe_q),
      .fe_count     (fe_count),
      .corr_busy    (corr_busy),
      .corr_rd_req  (corr_rd_req),
      .corr_rd_addr (corr_rd_addr),
      .buf_rd_gnt   (buf_rd_gnt),
      .buf_rd_data  (buf_rd_data),
      .buf_blk_valid(buf_blk_valid),
      .buf_blk_half (buf_blk_half),
      .buf_blk_start(buf_blk_start),
      .buf_ovr      (buf_ovr),
      .buf_halted   (buf_halted),
      .buf_ram_en   (buf_ram_en),
      .buf_ram_we   (buf_ram_we),
      .buf_ram_addr (buf_ram_addr),
      .buf_ram_wdata(buf_ram_wdata),
      .buf_ram_rdata(buf_ram_rdata)
  );

  ga_sram_1p #(
      .AW(GA_TRK_RAM_AW),
      .DW(GA_TRK_RAM_DW)
  ) u_buf_ram (
      .clk      (clk),
      .ram_en   (buf_ram_en),
      .ram_we   (buf_ram_we),
      .ram_addr (buf_ram_addr),
      .ram_wdata(buf_ram_wdata),
      .ram_rdata(buf_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Correlator
  // ---------------------------------------------------------------------------
  ga_trk_corr #(
      .CHANNELS   (CHANNELS),
      .BLOCK_WORDS(BLOCK_WORDS)
  ) u_corr (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .regs_enable    (regs_enable),
      .regs_tic       (regs_tic),
      .regs_tic_period(regs_tic_period),
      .regs_tic_arm   (regs_tic_arm),
      .buf_blk_valid  (buf_blk_valid),
      .buf_blk_half   (buf_blk_half),
      .buf_blk_start  (buf_blk_start),
      .buf_ovr        (buf_ovr),
      .buf_rd_gnt     (buf_rd_gnt),
      .buf_rd_data    (buf_rd_data),
      .corr_rd_req    (corr_rd_req),
      .corr_rd_addr   (corr_rd_addr),
      .corr_busy      (corr_busy),
      .loop_live      (loop_live),
      .corr_ctl_req   (corr_ctl_req),
      .corr_ctl_addr  (corr_ctl_addr),
      .loop_ctl_gnt   (loop_ctl_gnt),
      .loop_ctl_rdata (loop_ctl_rdata),
      .corr_q_valid   (corr_q_valid),
      .loop_q_ready   (loop_q_ready),
      .corr_q_type    (corr_q_type),
      .corr_q_chan    (corr_q_chan),
      .corr_q_cfg     (corr_q_cfg),
      .corr_q_epoch   (corr_q_epoch),
      .corr_q_data    (corr_q_data),
      .corr_ram_en    (corr_ram_en),
      .corr_ram_we    (corr_ram_we),
      .corr_ram_addr  (corr_ram_addr),
      .corr_ram_wdata (corr_ram_wdata),
      .corr_ram_rdata (corr_ram_rdata)
  );

  ga_sram_1p #(
      .AW(GA_TRK_RAM_AW),
      .DW(GA_TRK_RAM_DW)
  ) u_state_ram (
      .clk      (clk),
      .ram_en   (corr_ram_en),
      .ram_we   (corr_ram_we),
      .ram_addr (corr_ram_addr),
      .ram_wdata(corr_ram_wdata),
      .ram_rdata(corr_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Loop engine
  // ---------------------------------------------------------------------------
  ga_trk_loop #(
      .CHANNELS(CHANNELS)
  ) u_loop (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .regs_enable       (regs_enable),
      .regs_if_word      (regs_if_word),
      .buf_ovr           (buf_ovr),
      .corr_q_valid      (corr_q_valid),
      .loop_q_ready      (loop_q_ready),
      .corr_q_type       (corr_q_type),
      .corr_q_chan       (corr_q_chan),
      .corr_q_cfg        (corr_q_cfg),
      .corr_q_epoch      (corr_q_epoch),
      .corr_q_data       (corr_q_data),
      .loop_live         (loop_live),
      .corr_ctl_req      (corr_ctl_req),
      .corr_ctl_addr     (corr_ctl_addr),
      .loop_ctl_gnt      (loop_ctl_gnt),
      .loop_ctl_rdata    (loop_ctl_rdata),
      .regs_cmd_valid    (regs_cmd_valid),
      .loop_cmd_ready    (loop_cmd_ready),
      .regs_cmd_op       (regs_cmd_op),
      .regs_cmd_chan     (regs_cmd_chan),
      .regs_cmd_sample   (regs_cmd_sample),
      .regs_cmd_carr     (regs_cmd_carr),
      .regs_cmd_code     (regs_cmd_code),
      .regs_cmd_frac     (regs_cmd_frac),
      .regs_cmd_g2       (regs_cmd_g2),
      .regs_cmd_len      (regs_cmd_len),
      .regs_cmd_bp       (regs_cmd_bp),
      .regs_cmd_pull     (regs_cmd_pull),
      .regs_cmd_track    (regs_cmd_track),
      .loop_err_valid    (loop_err_valid),
      .loop_err_code     (loop_err_code),
      .loop_err_chan     (loop_err_chan),
      .regs_cf_req       (regs_cf_req),
      .regs_cf_we        (regs_cf_we),
      .regs_cf_addr      (regs_cf_addr),
      .regs_cf_wdata     (regs_cf_wdata),
      .loop_cf_gnt       (loop_cf_gnt),
      .loop_cf_rdata     (loop_cf_rdata),
      .loop_out_valid    (loop_out_valid),
      .regs_out_ready    (regs_out_ready),
      .loop_out_type     (loop_out_type),
      .loop_out_chan     (loop_out_chan),
      .loop_out_row      (loop_out_row),
      .loop_out_data     (loop_out_data),
      .regs_st_chan      (regs_st_chan),
      .loop_st_data      (loop_st_data),
      .loop_busy         (loop_busy),
      .loop_ctl_ram_en   (loop_ctl_ram_en),
      .loop_ctl_ram_we   (loop_ctl_ram_we),
      .loop_ctl_ram_addr (loop_ctl_ram_addr),
      .loop_ctl_ram_wdata(loop_ctl_ram_wdata),
      .loop_ctl_ram_rdata(loop_ctl_ram_rdata),
      .loop_st_ram_en    (loop_st_ram_en),
      .loop_st_ram_we    (loop_st_ram_we),
      .loop_st_ram_addr  (loop_st_ram_addr),
      .loop_st_ram_wdata (loop_st_ram_wdata),
      .loop_st_ram_rdata (loop_st_ram_rdata)
  );

  ga_sram_1p #(
      .AW(GA_TRK_RAM_AW),
      .DW(GA_TRK_RAM_DW)
  ) u_ctl_ram (
      .clk      (clk),
      .ram_en   (loop_ctl_ram_en),
      .ram_we   (loop_ctl_ram_we),
      .ram_addr (loop_ctl_ram_addr),
      .ram_wdata(loop_ctl_ram_wdata),
      .ram_rdata(loop_ctl_ram_rdata)
  );

  ga_sram_1p #(
      .AW(GA_TRK_RAM_AW),
      .DW(GA_TRK_RAM_DW)
  ) u_loop_ram (
      .clk      (clk),
      .ram_en   (loop_st_ram_en),
      .ram_we   (loop_st_ram_we),
      .ram_addr (loop_st_ram_addr),
      .ram_wdata(loop_st_ram_wdata),
      .ram_rdata(loop_st_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  ga_trk_regs #(
      .CHANNELS(CHANNELS)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .regs_enable    (regs_enable),
      .regs_tic       (regs_tic),
      .regs_tic_period(regs_tic_period),
      .regs_tic_arm   (regs_tic_arm),
      .regs_if_word   (regs_if_word),
      .buf_halted     (buf_halted),
      .buf_ovr        (buf_ovr),
      .corr_busy      (corr_busy),
      .loop_busy      (loop_busy),
      .regs_cmd_valid (regs_cmd_valid),
      .loop_cmd_ready (loop_cmd_ready),
      .regs_cmd_op    (regs_cmd_op),
      .regs_cmd_chan  (regs_cmd_chan),
      .regs_cmd_sample(regs_cmd_sample),
      .regs_cmd_carr  (regs_cmd_carr),
      .regs_cmd_code  (regs_cmd_code),
      .regs_cmd_frac  (regs_cmd_frac),
      .regs_cmd_g2    (regs_cmd_g2),
      .regs_cmd_len   (regs_cmd_len),
      .regs_cmd_bp    (regs_cmd_bp),
      .regs_cmd_pull  (regs_cmd_pull),
      .regs_cmd_track (regs_cmd_track),
      .loop_err_valid (loop_err_valid),
      .loop_err_code  (loop_err_code),
      .loop_err_chan  (loop_err_chan),
      .regs_cf_req    (regs_cf_req),
      .regs_cf_we     (regs_cf_we),
      .regs_cf_addr   (regs_cf_addr),
      .regs_cf_wdata  (regs_cf_wdata),
      .loop_cf_gnt    (loop_cf_gnt),
      .loop_cf_rdata  (loop_cf_rdata),
      .loop_out_valid (loop_out_valid),
      .regs_out_ready (regs_out_ready),
      .loop_out_type  (loop_out_type),
      .loop_out_chan  (loop_out_chan),
      .loop_out_row   (loop_out_row),
      .loop_out_data  (loop_out_data),
      .regs_st_chan   (regs_st_chan),
      .loop_st_data   (loop_st_data),
      .regs_ram_en    (regs_ram_en),
      .regs_ram_we    (regs_ram_we),
      .regs_ram_addr  (regs_ram_addr),
      .regs_ram_wdata (regs_ram_wdata),
      .regs_ram_rdata (regs_ram_rdata)
  );

  ga_sram_1p #(
      .AW(GA_TRK_RAM_AW),
      .DW(GA_TRK_RAM_DW)
  ) u_rpt_ram (
      .clk      (clk),
      .ram_en   (regs_ram_en),
      .ram_we   (regs_ram_we),
      .ram_addr (regs_ram_addr),
      .ram_wdata(regs_ram_wdata),
      .ram_rdata(regs_ram_rdata)
  );

endmodule
