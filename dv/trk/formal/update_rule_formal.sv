// =============================================================================
// update_rule_formal.sv : loop engine with a free correlator and registers
// =============================================================================

module update_rule_formal #(
    parameter integer CHANNELS = 4
) (
    input wire         clk,
    input wire         regs_enable,
    input wire [ 31:0] regs_if_word,
    input wire         buf_ovr,
    // correlator
    input wire         corr_q_valid,
    input wire [  2:0] corr_q_type,
    input wire [  5:0] corr_q_chan,
    input wire         corr_q_cfg,
    input wire [ 31:0] corr_q_epoch,
    input wire [169:0] corr_q_data,
    input wire         corr_ctl_req,
    input wire [  7:0] corr_ctl_addr,
    // registers
    input wire         regs_cmd_valid,
    input wire [  1:0] regs_cmd_op,
    input wire [  5:0] regs_cmd_chan,
    input wire [ 47:0] regs_cmd_sample,
    input wire [ 31:0] regs_cmd_carr,
    input wire [ 31:0] regs_cmd_code,
    input wire [ 31:0] regs_cmd_frac,
    input wire [  9:0] regs_cmd_g2,
    input wire [  2:0] regs_cmd_len,
    input wire [  4:0] regs_cmd_bp,
    input wire [  1:0] regs_cmd_pull,
    input wire [  1:0] regs_cmd_track,
    input wire         regs_cf_req,
    input wire         regs_cf_we,
    input wire [  4:0] regs_cf_addr,
    input wire [ 31:0] regs_cf_wdata,
    input wire         regs_out_ready,
    input wire [  5:0] regs_st_chan,
    // RAM outputs
    input wire [ 63:0] loop_ctl_ram_rdata,
    input wire [ 63:0] loop_st_ram_rdata
);

  `include "ga_trk_defs.vh"

  // verilog_format: off
  localparam [3:0] ENG_MICRO     = 4'd1;
  localparam [3:0] ENG_INT_SEL   = 4'd2;
  localparam [3:0] ENG_INT_SPACE = 4'd3;
  localparam [3:0] ENG_WRITE     = 4'd4;
  localparam [3:0] ENG_REPORT    = 4'd5;
  localparam [3:0] ENG_OVR       = 4'd8;
  localparam [1:0] KIND_INT      = 2'd0;
  localparam [1:0] KIND_START    = 2'd1;
  localparam [1:0] KIND_DONE     = 2'd3;
  localparam [6:0] POP_STEP      = 7'd2;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Cuts
  // ---------------------------------------------------------------------------
  // The RAM read data are free inputs, because no property reads stored data
  // and the engine branches on RAM contents only through its lock test. The
  // lock test outputs lost and flip are cut in the script, so every outcome
  // of the loop filters is covered and the loop arithmetic drops out.

  // Reset in the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // Tracked channel, picked by the solver and held
  reg [5:0] track_chan;
  always @(posedge clk) track_chan <= track_chan;

  // ---------------------------------------------------------------------------
  // Loop engine
  // ---------------------------------------------------------------------------
  wire [CHANNELS-1:0] loop_live;
  wire                loop_ctl_gnt;
  wire [        63:0] loop_ctl_rdata;
  wire                loop_q_ready;
  wire                loop_cmd_ready;
  wire                loop_err_valid;
  wire [         1:0] loop_err_code;
  wire [         5:0] loop_err_chan;
  wire                loop_cf_gnt;
  wire [        31:0] loop_cf_rdata;
  wire                loop_out_valid;
  wire [         1:0] loop_out_type;
  wire [         5:0] loop_out_chan;
  wire [         1:0] loop_out_row;
  wire [        63:0] loop_out_data;
  wire [         8:0] loop_st_data;
  wire                loop_busy;
  wire                loop_ctl_ram_en;
  wire                loop_ctl_ram_we;
  wire [         7:0] loop_ctl_ram_addr;
  wire [        63:0] loop_ctl_ram_wdata;
  wire                loop_st_ram_en;
  wire                loop_st_ram_we;
  wire [         7:0] loop_st_ram_addr;
  wire [        63:0] loop_st_ram_wdata;

  ga_trk_loop #(
      .CHANNELS(CHANNELS)
  ) u_loop (
      .clk               (clk),
      .rst_n             (rst_n),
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

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  update_rule_prop u_prop (
      .clk              (clk),
      .rst_n            (rst_n),
      .track_chan       (track_chan),
      .regs_enable      (regs_enable),
      .corr_q_valid     (corr_q_valid),
      .loop_q_ready     (loop_q_ready),
      .corr_q_type      (corr_q_type),
      .corr_q_chan      (corr_q_chan),
      .loop_busy        (loop_busy),
      .corr_ctl_req     (corr_ctl_req),
      .corr_ctl_addr    (corr_ctl_addr),
      .loop_ctl_gnt     (loop_ctl_gnt),
      .loop_ctl_ram_en  (loop_ctl_ram_en),
      .loop_ctl_ram_we  (loop_ctl_ram_we),
      .loop_ctl_ram_addr(loop_ctl_ram_addr),
      .loop_out_valid   (loop_out_valid),
      .regs_out_ready   (regs_out_ready),
      .loop_out_type    (loop_out_type),
      .loop_out_data    (loop_out_data),
      .regs_cmd_chan    (regs_cmd_chan),
      .cmd_start        (u_loop.cmd_start),
      .eng_idle         (u_loop.eng_idle)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The correlator holds an offered entry until it is taken, and a clear
  // (CTRL.ENABLE low or an overrun) empties its queue register on the next
  // cycle. The registers unit holds a command until it is taken, and drops
  // it on a clear.
  reg         q_hold_q;
  reg         q_clear_q;
  reg [  2:0] q_type_q;
  reg [  5:0] q_chan_q;
  reg         q_cfg_q;
  reg [ 31:0] q_epoch_q;
  reg [169:0] q_data_q;
  reg         cmd_hold_q;
  reg [  1:0] cmd_op_q;
  reg [  5:0] cmd_chan_q;
  reg         cf_hold_q;
  reg         cf_we_q;
  reg [  4:0] cf_addr_q;

  always @(posedge clk) begin
    q_hold_q   <= rst_n && regs_enable && !buf_ovr && corr_q_valid && !loop_q_ready;
    q_clear_q  <= !rst_n || !regs_enable || buf_ovr;
    q_type_q   <= corr_q_type;
    q_chan_q   <= corr_q_chan;
    q_cfg_q    <= corr_q_cfg;
    q_epoch_q  <= corr_q_epoch;
    q_data_q   <= corr_q_data;
    cmd_hold_q <= rst_n && regs_enable && regs_cmd_valid && !loop_cmd_ready;
    cmd_op_q   <= regs_cmd_op;
    cmd_chan_q <= regs_cmd_chan;
    cf_hold_q  <= rst_n && regs_cf_req && !loop_cf_gnt;
    cf_we_q    <= regs_cf_we;
    cf_addr_q  <= regs_cf_addr;
  end

  always @(*) begin
    track_in_range : assume (track_chan < CHANNELS);
    enable_in_reset : assume (rst_n || !regs_enable);
    ovr_enabled : assume (!buf_ovr || regs_enable);
    q_chan_range : assume (!corr_q_valid || corr_q_chan < CHANNELS);
    q_type_range : assume (!corr_q_valid || corr_q_type <= GA_TRK_Q_SET_DONE);
    q_cleared : assume (!q_clear_q || !corr_q_valid);
    q_held :
    assume (!q_hold_q || (corr_q_valid && corr_q_type == q_type_q &&
                                   corr_q_chan == q_chan_q && corr_q_cfg == q_cfg_q &&
                                   corr_q_epoch == q_epoch_q && corr_q_data == q_data_q));
    ctl_chan_range : assume (!corr_ctl_req || corr_ctl_addr[7:2] < CHANNELS);
    cmd_enabled : assume (!regs_cmd_valid || regs_enable);
    cmd_chan_range : assume (!regs_cmd_valid || regs_cmd_chan < CHANNELS);
    cmd_held :
    assume (!cmd_hold_q || (regs_cmd_valid && regs_cmd_op == cmd_op_q &&
                                       regs_cmd_chan == cmd_chan_q));
    cf_held :
    assume (!cf_hold_q || (regs_cf_req && regs_cf_we == cf_we_q && regs_cf_addr == cf_addr_q));
  end

  // Cover runs drive the tracked channel alone, started by a START command
  // and its START_DONE entry, with no other command, coefficient access,
  // overrun or output stall, so that the solver reaches a whole update
  // within the depth.
`ifdef UPDATE_COVER_QUIET
  always @(*) begin
    quiet_enable : assume (regs_enable == rst_n);
    quiet_no_ovr : assume (!buf_ovr);
    quiet_start :
    assume (!regs_cmd_valid || (regs_cmd_op == GA_TRK_OP_START && regs_cmd_chan == track_chan));
    quiet_no_coef : assume (!regs_cf_req);
    quiet_ready : assume (regs_out_ready);
    quiet_queue :
    assume (!corr_q_valid || ((corr_q_type == GA_TRK_Q_INT ||
                                             corr_q_type == GA_TRK_Q_START_DONE) &&
                                            corr_q_chan == track_chan));
    quiet_read : assume (!corr_ctl_req || corr_ctl_addr[7:2] == track_chan);
  end
`endif

  // ---------------------------------------------------------------------------
  // Engine state
  // ---------------------------------------------------------------------------
  wire [3:0] eng_state = u_loop.u_seq.eng_state_q;
  wire [1:0] eng_kind = u_loop.u_seq.eng_kind_q;
  wire eng_entry = u_loop.u_seq.eng_entry_q;
  wire [5:0] eng_chan = u_loop.u_seq.eng_chan_q;
  wire [6:0] eng_step = u_loop.u_seq.eng_step_q;
  wire eng_idle = u_loop.eng_idle;
  wire eng_cmd = u_loop.u_seq.eng_cmd_q;
  wire popped = u_loop.u_seq.entry_popped_q;
  wire [2:0] nx_state = u_loop.u_seq.nx_state_q;
  wire nx_prompt = u_loop.u_seq.nx_prompt_q;
  wire [1:0] ctl_row = u_loop.u_ctl.ctl_row_q;
  wire ctl_done = u_loop.u_ctl.ctl_done_q;
  wire held = u_prop.held_q;
  wire reported = u_prop.reported_q;
  wire written = u_prop.written_q;

  wire int_update = (eng_kind == KIND_INT) && eng_entry;
  wire       in_update = int_update &&
      ((eng_state == ENG_MICRO) || (eng_state == ENG_INT_SEL) ||
       (eng_state == ENG_INT_SPACE) || (eng_state == ENG_WRITE));
  wire after_pop = in_update || (int_update && eng_state == ENG_REPORT);
  wire       reportable = (eng_state == ENG_MICRO) || (eng_state == ENG_INT_SEL) ||
      (eng_state == ENG_INT_SPACE) || (eng_state == ENG_WRITE) || (eng_state == ENG_REPORT);
  wire       row0_due = (eng_state == ENG_MICRO) || (eng_state == ENG_INT_SEL) ||
      (eng_state == ENG_INT_SPACE) || ((eng_state == ENG_WRITE) && ctl_row == 2'd0 && !ctl_done);

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      inv_busy : assert (loop_busy == in_update);
      inv_popped :
      assert (!(int_update && eng_state == ENG_MICRO) || (popped == (eng_step > POP_STEP)));
      inv_popped_late : assert (!after_pop || eng_state == ENG_MICRO || popped);
      inv_state : assert (eng_state <= ENG_OVR);
      inv_micro :
      assert (!(eng_state == ENG_MICRO) || (int_update || (eng_kind == KIND_START && !eng_entry)));
      inv_int_steps :
      assert (!(eng_state == ENG_INT_SEL || eng_state == ENG_INT_SPACE) || int_update);
      inv_write :
      assert (!(eng_state == ENG_WRITE) || (eng_entry == (eng_kind == KIND_INT ||
                                                                    eng_kind == KIND_DONE)));
      inv_report :
      assert (!(eng_state == ENG_REPORT && eng_entry) ||
                           (eng_kind == KIND_INT || eng_kind == KIND_DONE));
      inv_prompt :
      assert (!(reportable && (eng_entry || eng_state == ENG_REPORT)) || (nx_prompt == int_update));
      inv_report_prompt :
      assert (!(eng_state == ENG_REPORT && nx_prompt) || (int_update && popped));
      inv_held : assert (!(held && loop_busy) || (eng_chan == track_chan && popped));
      inv_reported : assert (reported == (after_pop && popped && eng_chan == track_chan));
      inv_written : assert (!(reported && !row0_due && nx_state != GA_TRK_ST_LOST) || written);
      inv_skip :
      assert (!(reported && eng_state == ENG_WRITE && ctl_done && !written) ||
                         nx_state == GA_TRK_ST_LOST);
      inv_cmd_run :
      assert (!(u_prop.cmd_run_q && !eng_idle) || (eng_cmd && eng_chan == track_chan));
    end
  end

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  wire read_try = corr_ctl_req && (corr_ctl_addr[7:2] == track_chan);

  always @(posedge clk) begin
    if (rst_n) begin
      update_read_held_back : cover (read_try && !loop_ctl_gnt && u_prop.held_q && loop_busy);
      update_read_after : cover (read_try && loop_ctl_gnt && u_prop.written_q);
      update_report_running : cover (u_prop.report_taken && !u_prop.report_lost);
      update_cmd_held :
      cover (u_prop.slot_open && regs_cmd_valid && regs_cmd_chan == track_chan && eng_idle &&
             u_loop.u_coef.coef_ready && !u_prop.take);
      update_cmd_take_row0 : cover (u_prop.take && read_try && corr_ctl_addr[1:0] == 2'd0);
    end
  end

endmodule
