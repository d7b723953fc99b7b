// =============================================================================
// ga_trk_regs.v : tracking bank registers, reports and measurements
// =============================================================================

module ga_trk_regs #(
    parameter integer CHANNELS   = 48,
    parameter integer FIFO_DEPTH = 64
) (
    input  wire        clk,
    input  wire        rst_n,
    // APB3
    input  wire [13:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq,
    // bank configuration
    output wire        regs_enable,
    output wire [47:0] regs_tic,
    output wire [31:0] regs_tic_period,
    output wire        regs_tic_arm,
    output wire [31:0] regs_if_word,
    // bank status
    input  wire        buf_halted,
    input  wire        buf_ovr,
    input  wire        corr_busy,
    input  wire        loop_busy,
    // command
    output wire        regs_cmd_valid,
    input  wire        loop_cmd_ready,
    output wire [ 1:0] regs_cmd_op,
    output wire [ 5:0] regs_cmd_chan,
    output wire [47:0] regs_cmd_sample,
    output wire [31:0] regs_cmd_carr,
    output wire [31:0] regs_cmd_code,
    output wire [31:0] regs_cmd_frac,
    output wire [ 9:0] regs_cmd_g2,
    output wire [ 2:0] regs_cmd_len,
    output wire [ 4:0] regs_cmd_bp,
    output wire [ 1:0] regs_cmd_pull,
    output wire [ 1:0] regs_cmd_track,
    input  wire        loop_err_valid,
    input  wire [ 1:0] loop_err_code,
    input  wire [ 5:0] loop_err_chan,
    // coefficient port
    output wire        regs_cf_req,
    output wire        regs_cf_we,
    output wire [ 4:0] regs_cf_addr,
    output wire [31:0] regs_cf_wdata,
    input  wire        loop_cf_gnt,
    input  wire [31:0] loop_cf_rdata,
    // loop engine output
    input  wire        loop_out_valid,
    output wire        regs_out_ready,
    input  wire [ 1:0] loop_out_type,
    input  wire [ 5:0] loop_out_chan,
    input  wire [ 1:0] loop_out_row,
    input  wire [63:0] loop_out_data,
    // channel status
    output wire [ 5:0] regs_st_chan,
    input  wire [ 8:0] loop_st_data,
    // report and measurement RAM
    output wire        regs_ram_en,
    output wire        regs_ram_we,
    output wire [ 7:0] regs_ram_addr,
    output wire [63:0] regs_ram_wdata,
    input  wire [63:0] regs_ram_rdata
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  // verilog_format: off
  wire                regs_access;
  wire                regs_write;
  wire                regs_sel_ctrl;
  wire                regs_sel_if_word;
  wire                regs_sel_tic_lo;
  wire                regs_sel_tic_hi;
  wire                regs_sel_period;
  wire                regs_sel_seq;
  wire                regs_sel_irq_status;
  wire                regs_sel_irq_enable;
  wire                regs_sel_cmd_err;
  wire                regs_sel_drop;
  wire                regs_sel_rpt_hi;
  wire                regs_sel_rpt_en_lo;
  wire                regs_sel_rpt_en_hi;
  wire                regs_sel_written_lo;
  wire                regs_sel_written_hi;
  wire                regs_sel_load;
  wire                regs_sel_smp_lo;
  wire                regs_sel_smp_hi;
  wire                regs_sel_carr;
  wire                regs_sel_code;
  wire                regs_sel_frac;
  wire                regs_sel_param;
  wire                regs_sel_cmd;
  wire                regs_sel_coef;
  wire                regs_sel_meas;
  wire [         4:0] regs_index;
  wire                regs_ram_read;
  wire                regs_ram_done;
  wire                regs_coef_ready;
  wire                regs_cmd_refuse;
  wire                regs_cmd_reject;
  wire                regs_period_bad;
  wire                regs_spacing_bad;
  wire [        31:0] regs_config_rdata;
  wire [        31:0] regs_cmd_rdata;
  wire [        31:0] regs_store_rdata;
  wire [        31:0] regs_coef_rdata;
  wire [         6:0] regs_fifo_count;
  wire                regs_rd_blank;
  wire [CHANNELS-1:0] regs_rpt_off;
  wire                regs_push;
  wire                regs_drop;
  wire                regs_out_set;
  wire                regs_state_change;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Decode, access phase and read data
  // ---------------------------------------------------------------------------
  ga_trk_regs_apb #(
      .CHANNELS(CHANNELS)
  ) u_apb (
      .clk                (clk),
      .rst_n              (rst_n),
      .paddr              (paddr),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .regs_access        (regs_access),
      .regs_write         (regs_write),
      .regs_sel_ctrl      (regs_sel_ctrl),
      .regs_sel_if_word   (regs_sel_if_word),
      .regs_sel_tic_lo    (regs_sel_tic_lo),
      .regs_sel_tic_hi    (regs_sel_tic_hi),
      .regs_sel_period    (regs_sel_period),
      .regs_sel_seq       (regs_sel_seq),
      .regs_sel_irq_status(regs_sel_irq_status),
      .regs_sel_irq_enable(regs_sel_irq_enable),
      .regs_sel_cmd_err   (regs_sel_cmd_err),
      .regs_sel_drop      (regs_sel_drop),
      .regs_sel_rpt_hi    (regs_sel_rpt_hi),
      .regs_sel_rpt_en_lo (regs_sel_rpt_en_lo),
      .regs_sel_rpt_en_hi (regs_sel_rpt_en_hi),
      .regs_sel_written_lo(regs_sel_written_lo),
      .regs_sel_written_hi(regs_sel_written_hi),
      .regs_sel_load      (regs_sel_load),
      .regs_sel_smp_lo    (regs_sel_smp_lo),
      .regs_sel_smp_hi    (regs_sel_smp_hi),
      .regs_sel_carr      (regs_sel_carr),
      .regs_sel_code      (regs_sel_code),
      .regs_sel_frac      (regs_sel_frac),
      .regs_sel_param     (regs_sel_param),
      .regs_sel_cmd       (regs_sel_cmd),
      .regs_sel_coef      (regs_sel_coef),
      .regs_sel_meas      (regs_sel_meas),
      .regs_index         (regs_index),
      .regs_ram_read      (regs_ram_read),
      .regs_ram_done      (regs_ram_done),
      .regs_coef_ready    (regs_coef_ready),
      .regs_cmd_refuse    (regs_cmd_refuse),
      .regs_period_bad    (regs_period_bad),
      .regs_spacing_bad   (regs_spacing_bad),
      .regs_config_rdata  (regs_config_rdata),
      .regs_cmd_rdata     (regs_cmd_rdata),
      .regs_store_rdata   (regs_store_rdata),
      .regs_coef_rdata    (regs_coef_rdata),
      .regs_enable        (regs_enable),
      .buf_halted         (buf_halted),
      .regs_cmd_valid     (regs_cmd_valid),
      .regs_fifo_count    (regs_fifo_count),
      .regs_rd_blank      (regs_rd_blank),
      .regs_st_chan       (regs_st_chan),
      .loop_st_data       (loop_st_data)
  );

  // ---------------------------------------------------------------------------
  // Configuration, sticky registers, load and interrupt
  // ---------------------------------------------------------------------------
  ga_trk_regs_config #(
      .CHANNELS(CHANNELS)
  ) u_config (
      .clk                (clk),
      .rst_n              (rst_n),
      .pwdata             (pwdata),
      .regs_write         (regs_write),
      .regs_sel_ctrl      (regs_sel_ctrl),
      .regs_sel_if_word   (regs_sel_if_word),
      .regs_sel_tic_lo    (regs_sel_tic_lo),
      .regs_sel_tic_hi    (regs_sel_tic_hi),
      .regs_sel_period    (regs_sel_period),
      .regs_sel_irq_status(regs_sel_irq_status),
      .regs_sel_irq_enable(regs_sel_irq_enable),
      .regs_sel_cmd_err   (regs_sel_cmd_err),
      .regs_sel_drop      (regs_sel_drop),
      .regs_sel_rpt_en_lo (regs_sel_rpt_en_lo),
      .regs_sel_rpt_en_hi (regs_sel_rpt_en_hi),
      .regs_sel_load      (regs_sel_load),
      .regs_period_bad    (regs_period_bad),
      .regs_config_rdata  (regs_config_rdata),
      .regs_push          (regs_push),
      .regs_drop          (regs_drop),
      .regs_out_set       (regs_out_set),
      .regs_state_change  (regs_state_change),
      .regs_cmd_reject    (regs_cmd_reject),
      .loop_err_valid     (loop_err_valid),
      .loop_err_code      (loop_err_code),
      .loop_err_chan      (loop_err_chan),
      .buf_ovr            (buf_ovr),
      .corr_busy          (corr_busy),
      .loop_busy          (loop_busy),
      .regs_enable        (regs_enable),
      .regs_tic           (regs_tic),
      .regs_tic_period    (regs_tic_period),
      .regs_tic_arm       (regs_tic_arm),
      .regs_if_word       (regs_if_word),
      .regs_rpt_off       (regs_rpt_off),
      .irq                (irq)
  );

  // ---------------------------------------------------------------------------
  // Command staging
  // ---------------------------------------------------------------------------
  ga_trk_regs_cmd #(
      .CHANNELS(CHANNELS)
  ) u_cmd (
      .clk            (clk),
      .rst_n          (rst_n),
      .pwdata         (pwdata),
      .regs_write     (regs_write),
      .regs_sel_ctrl  (regs_sel_ctrl),
      .regs_sel_smp_lo(regs_sel_smp_lo),
      .regs_sel_smp_hi(regs_sel_smp_hi),
      .regs_sel_carr  (regs_sel_carr),
      .regs_sel_code  (regs_sel_code),
      .regs_sel_frac  (regs_sel_frac),
      .regs_sel_param (regs_sel_param),
      .regs_sel_cmd   (regs_sel_cmd),
      .regs_cmd_refuse(regs_cmd_refuse),
      .regs_cmd_reject(regs_cmd_reject),
      .regs_cmd_rdata (regs_cmd_rdata),
      .regs_enable    (regs_enable),
      .buf_halted     (buf_halted),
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
      .regs_cmd_track (regs_cmd_track)
  );

  // ---------------------------------------------------------------------------
  // Coefficient buffer
  // ---------------------------------------------------------------------------
  ga_trk_regs_coef u_coef (
      .clk             (clk),
      .rst_n           (rst_n),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .regs_access     (regs_access),
      .regs_write      (regs_write),
      .regs_sel_coef   (regs_sel_coef),
      .regs_index      (regs_index),
      .regs_next_word  (paddr[4:2]),
      .regs_coef_ready (regs_coef_ready),
      .regs_spacing_bad(regs_spacing_bad),
      .regs_coef_rdata (regs_coef_rdata),
      .regs_cf_req     (regs_cf_req),
      .regs_cf_we      (regs_cf_we),
      .regs_cf_addr    (regs_cf_addr),
      .regs_cf_wdata   (regs_cf_wdata),
      .loop_cf_gnt     (loop_cf_gnt),
      .loop_cf_rdata   (loop_cf_rdata)
  );

  // ---------------------------------------------------------------------------
  // Report FIFO, measurement rows and sequence lock
  // ---------------------------------------------------------------------------
  ga_trk_regs_store #(
      .CHANNELS  (CHANNELS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_enable        (regs_enable),
      .regs_rpt_off       (regs_rpt_off),
      .regs_sel_seq       (regs_sel_seq),
      .regs_sel_written_lo(regs_sel_written_lo),
      .regs_sel_written_hi(regs_sel_written_hi),
      .regs_sel_rpt_hi    (regs_sel_rpt_hi),
      .regs_sel_meas      (regs_sel_meas),
      .regs_meas_addr     (paddr[10:2]),
      .regs_ram_read      (regs_ram_read),
      .regs_ram_done      (regs_ram_done),
      .regs_rd_blank      (regs_rd_blank),
      .regs_store_rdata   (regs_store_rdata),
      .loop_out_valid     (loop_out_valid),
      .regs_out_ready     (regs_out_ready),
      .loop_out_type      (loop_out_type),
      .loop_out_chan      (loop_out_chan),
      .loop_out_row       (loop_out_row),
      .loop_rpt_chan      (loop_out_data[GA_TRK_RPT_CHAN+:GA_TRK_CHAN_W]),
      .loop_rpt_change    (loop_out_data[GA_TRK_RPT_CHANGE]),
      .regs_push          (regs_push),
      .regs_drop          (regs_drop),
      .regs_out_set       (regs_out_set),
      .regs_state_change  (regs_state_change),
      .regs_fifo_count    (regs_fifo_count),
      .regs_ram_en        (regs_ram_en),
      .regs_ram_we        (regs_ram_we),
      .regs_ram_addr      (regs_ram_addr),
      .regs_ram_rdata     (regs_ram_rdata)
  );

  assign regs_ram_wdata = loop_out_data;

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  generate
    if ((CHANNELS < 1) || (CHANNELS > GA_TRK_CHANNELS)) begin : g_bad_size
      // Elaboration stops here for an unsupported size.
      ga_trk_regs_size_unsupported u_missing ();
    end
  endgenerate

endmodule
