// =============================================================================
// ga_trk_loop.v : tracking loop engine
// =============================================================================

module ga_trk_loop #(
    parameter integer CHANNELS = 48
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                regs_enable,
    input  wire [        31:0] regs_if_word,
    input  wire                buf_ovr,
    input  wire                corr_q_valid,
    output wire                loop_q_ready,
    input  wire [         2:0] corr_q_type,
    input  wire [         5:0] corr_q_chan,
    input  wire                corr_q_cfg,
    input  wire [        31:0] corr_q_epoch,
    input  wire [       169:0] corr_q_data,
    output wire [CHANNELS-1:0] loop_live,
    input  wire                corr_ctl_req,
    input  wire [         7:0] corr_ctl_addr,
    output wire                loop_ctl_gnt,
    output wire [        63:0] loop_ctl_rdata,
    input  wire                regs_cmd_valid,
    output wire                loop_cmd_ready,
    input  wire [         1:0] regs_cmd_op,
    input  wire [         5:0] regs_cmd_chan,
    input  wire [        47:0] regs_cmd_sample,
    input  wire [        31:0] regs_cmd_carr,
    input  wire [        31:0] regs_cmd_code,
    input  wire [        31:0] regs_cmd_frac,
    input  wire [         9:0] regs_cmd_g2,
    input  wire [         2:0] regs_cmd_len,
    input  wire [         4:0] regs_cmd_bp,
    input  wire [         1:0] regs_cmd_pull,
    input  wire [         1:0] regs_cmd_track,
    output wire                loop_err_valid,
    output wire [         1:0] loop_err_code,
    output wire [         5:0] loop_err_chan,
    input  wire                regs_cf_req,
    input  wire                regs_cf_we,
    input  wire [         4:0] regs_cf_addr,
    input  wire [        31:0] regs_cf_wdata,
    output wire                loop_cf_gnt,
    output wire [        31:0] loop_cf_rdata,
    output wire                loop_out_valid,
    input  wire                regs_out_ready,
    output wire [         1:0] loop_out_type,
    output wire [         5:0] loop_out_chan,
    output wire [         1:0] loop_out_row,
    output wire [        63:0] loop_out_data,
    input  wire [         5:0] regs_st_chan,
    output wire [         8:0] loop_st_data,
    output wire                loop_busy,
    output wire                loop_ctl_ram_en,
    output wire                loop_ctl_ram_we,
    output wire [         7:0] loop_ctl_ram_addr,
    output wire [        63:0] loop_ctl_ram_wdata,
    input  wire [        63:0] loop_ctl_ram_rdata,
    output wire                loop_st_ram_en,
    output wire                loop_st_ram_we,
    output wire [         7:0] loop_st_ram_addr,
    output wire [        63:0] loop_st_ram_wdata,
    input  wire [        63:0] loop_st_ram_rdata
);

  `include "ga_trk_defs.vh"

  wire        bank_clear = ~regs_enable;

  // ---------------------------------------------------------------------------
  // Nets between the units
  // ---------------------------------------------------------------------------
  wire        st_we;
  wire [ 5:0] st_chan;
  wire [ 2:0] st_state;
  wire [ 1:0] st_reason;
  wire        st_outst;
  wire [ 5:0] sel_chan;
  wire [ 2:0] sel_state;
  wire [ 1:0] sel_reason;
  wire        sel_outst;
  wire        eng_idle;
  wire [ 5:0] eng_chan;
  wire        eng_cfg;
  wire [ 6:0] eng_step;
  wire        micro_start;
  wire        micro_int;
  wire        int_take;
  wire        int_ready;
  wire        space_read;
  wire        nx_track;
  wire [ 3:0] pend_sets;
  wire        cmd_start;
  wire        cmd_hold;
  wire [ 1:0] eng_kind;
  wire        eng_cmd;
  wire        int_hold;
  wire        write_go;
  wire        write_run;
  wire [ 1:0] ctl_first;
  wire [ 1:0] ctl_last;
  wire        ctl_skip;
  wire        write_end;
  wire        ctl1_got;
  wire        path_wait;
  wire        path_last;
  wire        arith_done;
  wire        lost;
  wire        flip;
  wire [31:0] carr_word;
  wire [31:0] code_word;
  wire [ 4:0] spacing;
  wire [15:0] int_ps;
  wire [15:0] int_qs;
  wire        cordic_start;
  wire        div_start;
  wire [15:0] cordic_theta;
  wire        cordic_done;
  wire [15:0] div_quot;
  wire        div_done;
  wire        coef_ready;
  wire        path_ram_en;
  wire        path_ram_we;
  wire [ 7:0] path_ram_addr;
  wire [63:0] path_ram_wdata;

  // ---------------------------------------------------------------------------
  // Channel states
  // ---------------------------------------------------------------------------
  ga_trk_loop_status #(
      .CHANNELS(CHANNELS)
  ) u_status (
      .clk         (clk),
      .rst_n       (rst_n),
      .status_clear(bank_clear),
      .st_we       (st_we),
      .st_chan     (st_chan),
      .st_state    (st_state),
      .st_reason   (st_reason),
      .st_outst    (st_outst),
      .sel_chan    (sel_chan),
      .sel_state   (sel_state),
      .sel_reason  (sel_reason),
      .sel_outst   (sel_outst),
      .loop_live   (loop_live),
      .regs_st_chan(regs_st_chan),
      .loop_st_data(loop_st_data)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  ga_trk_loop_seq #(
      .CHANNELS(CHANNELS)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_enable   (regs_enable),
      .buf_ovr       (buf_ovr),
      .seq_go        (coef_ready),
      .corr_q_valid  (corr_q_valid),
      .loop_q_ready  (loop_q_ready),
      .corr_q_type   (corr_q_type),
      .corr_q_chan   (corr_q_chan),
      .corr_q_cfg    (corr_q_cfg),
      .corr_q_epoch  (corr_q_epoch),
      .corr_q_data   (corr_q_data),
      .regs_cmd_valid(regs_cmd_valid),
      .loop_cmd_ready(loop_cmd_ready),
      .regs_cmd_op   (regs_cmd_op),
      .regs_cmd_chan (regs_cmd_chan),
      .cmd_hold      (cmd_hold),
      .loop_err_valid(loop_err_valid),
      .loop_err_code (loop_err_code),
      .loop_err_chan (loop_err_chan),
      .loop_out_valid(loop_out_valid),
      .regs_out_ready(regs_out_ready),
      .loop_out_type (loop_out_type),
      .loop_out_chan (loop_out_chan),
      .loop_out_row  (loop_out_row),
      .loop_out_data (loop_out_data),
      .loop_busy     (loop_busy),
      .st_we         (st_we),
      .st_chan       (st_chan),
      .st_state      (st_state),
      .st_reason     (st_reason),
      .st_outst      (st_outst),
      .sel_chan      (sel_chan),
      .sel_state     (sel_state),
      .sel_reason    (sel_reason),
      .sel_outst     (sel_outst),
      .eng_idle      (eng_idle),
      .eng_chan      (eng_chan),
      .eng_cfg       (eng_cfg),
      .eng_step      (eng_step),
      .micro_start   (micro_start),
      .micro_int     (micro_int),
      .int_take      (int_take),
      .int_ready     (int_ready),
      .space_read    (space_read),
      .nx_track      (nx_track),
      .cmd_start     (cmd_start),
      .eng_kind      (eng_kind),
      .eng_cmd       (eng_cmd),
      .int_hold      (int_hold),
      .write_go      (write_go),
      .write_run     (write_run),
      .ctl_first     (ctl_first),
      .ctl_last      (ctl_last),
      .ctl_skip      (ctl_skip),
      .write_end     (write_end),
      .ctl1_got      (ctl1_got),
      .path_wait     (path_wait),
      .path_last     (path_last),
      .arith_done    (arith_done),
      .lost          (lost),
      .flip          (flip),
      .int_ps        (int_ps),
      .int_qs        (int_qs)
  );

  // ---------------------------------------------------------------------------
  // Control rows
  // ---------------------------------------------------------------------------
  ga_trk_loop_ctl u_ctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_clear         (bank_clear),
      .corr_ctl_req      (corr_ctl_req),
      .corr_ctl_addr     (corr_ctl_addr),
      .loop_ctl_gnt      (loop_ctl_gnt),
      .loop_ctl_rdata    (loop_ctl_rdata),
      .corr_q_valid      (corr_q_valid),
      .corr_q_type       (corr_q_type),
      .corr_q_chan       (corr_q_chan),
      .loop_ctl_ram_en   (loop_ctl_ram_en),
      .loop_ctl_ram_we   (loop_ctl_ram_we),
      .loop_ctl_ram_addr (loop_ctl_ram_addr),
      .loop_ctl_ram_wdata(loop_ctl_ram_wdata),
      .loop_ctl_ram_rdata(loop_ctl_ram_rdata),
      .regs_cmd_op       (regs_cmd_op),
      .regs_cmd_chan     (regs_cmd_chan),
      .cmd_start         (cmd_start),
      .cmd_hold          (cmd_hold),
      .regs_cmd_sample   (regs_cmd_sample),
      .regs_cmd_frac     (regs_cmd_frac),
      .regs_cmd_g2       (regs_cmd_g2),
      .regs_cmd_len      (regs_cmd_len),
      .regs_cmd_bp       (regs_cmd_bp),
      .regs_cmd_pull     (regs_cmd_pull),
      .regs_cmd_track    (regs_cmd_track),
      .eng_chan          (eng_chan),
      .eng_kind          (eng_kind),
      .eng_cfg           (eng_cfg),
      .eng_cmd           (eng_cmd),
      .int_hold          (int_hold),
      .int_take          (int_take),
      .micro_int         (micro_int),
      .write_go          (write_go),
      .write_run         (write_run),
      .ctl_first         (ctl_first),
      .ctl_last          (ctl_last),
      .ctl_skip          (ctl_skip),
      .write_end         (write_end),
      .ctl1_got          (ctl1_got),
      .pend_sets         (pend_sets),
      .carr_word         (carr_word),
      .code_word         (code_word),
      .spacing           (spacing)
  );

  // ---------------------------------------------------------------------------
  // Discriminators
  // ---------------------------------------------------------------------------
  ga_trk_loop_disc u_disc (
      .clk         (clk),
      .rst_n       (rst_n),
      .disc_clear  (bank_clear),
      .micro_int   (micro_int),
      .eng_step    (eng_step),
      .cordic_start(cordic_start),
      .div_start   (div_start),
      .head_ie     (corr_q_data[GA_TRK_QD_IE+:GA_TRK_ACC_W]),
      .head_qe     (corr_q_data[GA_TRK_QD_QE+:GA_TRK_ACC_W]),
      .head_ip     (corr_q_data[GA_TRK_QD_IP+:GA_TRK_ACC_W]),
      .head_qp     (corr_q_data[GA_TRK_QD_QP+:GA_TRK_ACC_W]),
      .head_il     (corr_q_data[GA_TRK_QD_IL+:GA_TRK_ACC_W]),
      .head_ql     (corr_q_data[GA_TRK_QD_QL+:GA_TRK_ACC_W]),
      .cordic_theta(cordic_theta),
      .cordic_done (cordic_done),
      .div_quot    (div_quot),
      .div_done    (div_done)
  );

  // ---------------------------------------------------------------------------
  // Microcode and arithmetic
  // ---------------------------------------------------------------------------
  ga_trk_loop_path u_path (
      .clk           (clk),
      .rst_n         (rst_n),
      .path_clear    (bank_clear),
      .regs_if_word  (regs_if_word),
      .micro_start   (micro_start),
      .micro_int     (micro_int),
      .eng_step      (eng_step),
      .eng_chan      (eng_chan),
      .eng_cfg       (eng_cfg),
      .int_take      (int_take),
      .int_ready     (int_ready),
      .space_read    (space_read),
      .nx_track      (nx_track),
      .sel_track     (sel_state == GA_TRK_ST_TRACK),
      .pend_sets     (pend_sets),
      .cmd_start     (cmd_start),
      .regs_cmd_carr (regs_cmd_carr),
      .regs_cmd_code (regs_cmd_code),
      .regs_cmd_pull (regs_cmd_pull),
      .regs_cmd_track(regs_cmd_track),
      .head_ip       (corr_q_data[GA_TRK_QD_IP+:GA_TRK_ACC_W]),
      .head_qp       (corr_q_data[GA_TRK_QD_QP+:GA_TRK_ACC_W]),
      .cordic_theta  (cordic_theta),
      .div_quot      (div_quot),
      .cordic_done   (cordic_done),
      .div_done      (div_done),
      .cordic_start  (cordic_start),
      .div_start     (div_start),
      .path_wait     (path_wait),
      .path_last     (path_last),
      .arith_done    (arith_done),
      .lost          (lost),
      .flip          (flip),
      .carr_word     (carr_word),
      .code_word     (code_word),
      .spacing       (spacing),
      .int_ps        (int_ps),
      .int_qs        (int_qs),
      .path_ram_en   (path_ram_en),
      .path_ram_we   (path_ram_we),
      .path_ram_addr (path_ram_addr),
      .path_ram_wdata(path_ram_wdata),
      .path_ram_rdata(loop_st_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Coefficient port and loop state RAM
  // ---------------------------------------------------------------------------
  ga_trk_loop_coef u_coef (
      .clk              (clk),
      .rst_n            (rst_n),
      .eng_idle         (eng_idle),
      .coef_ready       (coef_ready),
      .regs_cf_req      (regs_cf_req),
      .regs_cf_we       (regs_cf_we),
      .regs_cf_addr     (regs_cf_addr),
      .regs_cf_wdata    (regs_cf_wdata),
      .loop_cf_gnt      (loop_cf_gnt),
      .loop_cf_rdata    (loop_cf_rdata),
      .path_ram_en      (path_ram_en),
      .path_ram_we      (path_ram_we),
      .path_ram_addr    (path_ram_addr),
      .path_ram_wdata   (path_ram_wdata),
      .loop_st_ram_en   (loop_st_ram_en),
      .loop_st_ram_we   (loop_st_ram_we),
      .loop_st_ram_addr (loop_st_ram_addr),
      .loop_st_ram_wdata(loop_st_ram_wdata),
      .loop_st_ram_rdata(loop_st_ram_rdata)
  );

endmodule
