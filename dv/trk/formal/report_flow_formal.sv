// =============================================================================
// report_flow_formal.sv : loop engine and registers with a free correlator
// =============================================================================

module report_flow_formal #(
    parameter integer CHANNELS   = 4,
    parameter integer FIFO_DEPTH = 4
) (
    input wire         clk,
    // APB3
    input wire [ 13:0] paddr,
    input wire         psel,
    input wire         penable,
    input wire         pwrite,
    input wire [ 31:0] pwdata,
    // block buffer
    input wire         buf_ovr,
    input wire         buf_halted,
    // correlator
    input wire         corr_busy,
    input wire         corr_q_valid,
    input wire [  2:0] corr_q_type,
    input wire [  5:0] corr_q_chan,
    input wire         corr_q_cfg,
    input wire [ 31:0] corr_q_epoch,
    input wire [169:0] corr_q_data,
    input wire         corr_ctl_req,
    input wire [  7:0] corr_ctl_addr,
    // RAM outputs
    input wire [ 63:0] loop_ctl_ram_rdata,
    input wire [ 63:0] loop_st_ram_rdata,
    input wire [ 63:0] regs_ram_rdata
);

  `include "ga_trk_defs.vh"

  // verilog_format: off
  localparam [3:0] ENG_MICRO     = 4'd1;
  localparam [3:0] ENG_INT_SEL   = 4'd2;
  localparam [3:0] ENG_INT_SPACE = 4'd3;
  localparam [3:0] ENG_WRITE     = 4'd4;
  localparam [3:0] ENG_REPORT    = 4'd5;
  localparam [3:0] ENG_SNAP      = 4'd6;
  localparam [3:0] ENG_SET_DONE  = 4'd7;
  localparam [3:0] ENG_OVR       = 4'd8;
  localparam [1:0] KIND_INT      = 2'd0;
  localparam [1:0] KIND_START    = 2'd1;
  localparam [1:0] KIND_DONE     = 2'd3;
  localparam [6:0] POP_STEP      = 7'd2;
  localparam integer INDEX_W     = $clog2(FIFO_DEPTH);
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

  // ---------------------------------------------------------------------------
  // Unit interconnect
  // ---------------------------------------------------------------------------
  wire [        31:0] prdata;
  wire                pready;
  wire                pslverr;
  wire                irq;
  wire                regs_enable;
  wire [        47:0] regs_tic;
  wire [        31:0] regs_tic_period;
  wire                regs_tic_arm;
  wire [        31:0] regs_if_word;
  wire                regs_cmd_valid;
  wire [         1:0] regs_cmd_op;
  wire [         5:0] regs_cmd_chan;
  wire [        47:0] regs_cmd_sample;
  wire [        31:0] regs_cmd_carr;
  wire [        31:0] regs_cmd_code;
  wire [        31:0] regs_cmd_frac;
  wire [         9:0] regs_cmd_g2;
  wire [         2:0] regs_cmd_len;
  wire [         4:0] regs_cmd_bp;
  wire [         1:0] regs_cmd_pull;
  wire [         1:0] regs_cmd_track;
  wire                regs_cf_req;
  wire                regs_cf_we;
  wire [         4:0] regs_cf_addr;
  wire [        31:0] regs_cf_wdata;
  wire                regs_out_ready;
  wire [         5:0] regs_st_chan;
  wire                regs_ram_en;
  wire                regs_ram_we;
  wire [         7:0] regs_ram_addr;
  wire [        63:0] regs_ram_wdata;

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

  // ---------------------------------------------------------------------------
  // Loop engine
  // ---------------------------------------------------------------------------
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
  // Registers
  // ---------------------------------------------------------------------------
  ga_trk_regs #(
      .CHANNELS  (CHANNELS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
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

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  wire eng_idle = u_loop.u_seq.eng_idle;

  report_flow_prop #(
      .CHANNELS  (CHANNELS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_prop (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_enable   (regs_enable),
      .buf_ovr       (buf_ovr),
      .corr_q_valid  (corr_q_valid),
      .loop_q_ready  (loop_q_ready),
      .corr_q_type   (corr_q_type),
      .corr_q_chan   (corr_q_chan),
      .corr_q_epoch  (corr_q_epoch),
      .loop_live     (loop_live),
      .loop_busy     (loop_busy),
      .eng_idle      (eng_idle),
      .loop_out_valid(loop_out_valid),
      .regs_out_ready(regs_out_ready),
      .loop_out_type (loop_out_type),
      .loop_out_data (loop_out_data),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .prdata        (prdata),
      .pready        (pready),
      .regs_ram_en   (regs_ram_en),
      .regs_ram_we   (regs_ram_we),
      .regs_ram_addr (regs_ram_addr),
      .regs_ram_wdata(regs_ram_wdata)
  );

  // ---------------------------------------------------------------------------
  // APB3 requester rules
  // ---------------------------------------------------------------------------
  reg        apb_hold_q;
  reg [13:0] apb_addr_q;
  reg        apb_write_q;
  reg [31:0] apb_wdata_q;

  always @(posedge clk) begin
    apb_hold_q  <= rst_n && psel && !(penable && pready);
    apb_addr_q  <= paddr;
    apb_write_q <= pwrite;
    apb_wdata_q <= pwdata;
  end

  always @(*) begin
    apb_idle_in_reset : assume (rst_n || !psel);
    apb_enable_in_select : assume (!penable || psel);
    apb_access_follows : assume (!apb_hold_q || (psel && penable));
    apb_addr_held : assume (!apb_hold_q || paddr == apb_addr_q);
    apb_write_held : assume (!apb_hold_q || pwrite == apb_write_q);
    apb_wdata_held : assume (!apb_hold_q || pwdata == apb_wdata_q);
    apb_enable_after_setup : assume (!penable || apb_hold_q);
  end

  // ---------------------------------------------------------------------------
  // Correlator and buffer rules
  // ---------------------------------------------------------------------------
  // The correlator holds an offered entry until it is taken, and a clear
  // (CTRL.ENABLE low or an overrun) empties its queue register on the next
  // cycle. It makes no INT for a channel in WAIT, whose state it never
  // reads or writes.
  reg         q_hold_q;
  reg         q_clear_q;
  reg [  2:0] q_type_q;
  reg [  5:0] q_chan_q;
  reg         q_cfg_q;
  reg [ 31:0] q_epoch_q;
  reg [169:0] q_data_q;

  always @(posedge clk) begin
    q_hold_q  <= rst_n && regs_enable && !buf_ovr && corr_q_valid && !loop_q_ready;
    q_clear_q <= !rst_n || !regs_enable || buf_ovr;
    q_type_q  <= corr_q_type;
    q_chan_q  <= corr_q_chan;
    q_cfg_q   <= corr_q_cfg;
    q_epoch_q <= corr_q_epoch;
    q_data_q  <= corr_q_data;
  end

  wire [2:0] head_state = u_loop.sel_state;
  wire       head_wait = eng_idle && (head_state == GA_TRK_ST_WAIT);

  always @(*) begin
    ovr_enabled : assume (!buf_ovr || regs_enable);
    q_chan_range : assume (!corr_q_valid || corr_q_chan < CHANNELS);
    q_type_range : assume (!corr_q_valid || corr_q_type <= GA_TRK_Q_SET_DONE);
    q_cleared : assume (!q_clear_q || !corr_q_valid);
    q_held :
    assume (!q_hold_q || (corr_q_valid && corr_q_type == q_type_q &&
                                   corr_q_chan == q_chan_q && corr_q_cfg == q_cfg_q &&
                                   corr_q_epoch == q_epoch_q && corr_q_data == q_data_q));
    q_no_wait_int :
    assume (!(corr_q_valid && corr_q_type == GA_TRK_Q_INT && head_wait && !u_loop.u_seq.cmd_start));
    ctl_chan_range : assume (!corr_ctl_req || corr_ctl_addr[7:2] < CHANNELS);
  end

  // ---------------------------------------------------------------------------
  // Engine state
  // ---------------------------------------------------------------------------
  wire [3:0] eng_state = u_loop.u_seq.eng_state_q;
  wire [1:0] eng_kind = u_loop.u_seq.eng_kind_q;
  wire eng_entry = u_loop.u_seq.eng_entry_q;
  wire [5:0] eng_chan = u_loop.u_seq.eng_chan_q;
  wire [6:0] eng_step = u_loop.u_seq.eng_step_q;
  wire popped = u_loop.u_seq.entry_popped_q;
  wire nx_prompt = u_loop.u_seq.nx_prompt_q;
  wire [18:0] int_epoch = u_loop.u_seq.int_epoch_q;

  wire int_update = (eng_kind == KIND_INT) && eng_entry;
  wire        in_update = int_update &&
      ((eng_state == ENG_MICRO) || (eng_state == ENG_INT_SEL) ||
       (eng_state == ENG_INT_SPACE) || (eng_state == ENG_WRITE));
  wire after_pop = in_update || (int_update && eng_state == ENG_REPORT);
  wire        reportable = (eng_state == ENG_MICRO) || (eng_state == ENG_INT_SEL) ||
      (eng_state == ENG_INT_SPACE) || (eng_state == ENG_WRITE) || (eng_state == ENG_REPORT);

  // The engine works on the offered entry in place until it takes it.
  wire entry_held = eng_entry && !eng_idle && (eng_state != ENG_OVR) && !popped && corr_q_valid;
  reg entry_type_ok;

  always @(*) begin
    case (eng_state)
      ENG_SNAP:     entry_type_ok = (corr_q_type == GA_TRK_Q_SNAP);
      ENG_SET_DONE: entry_type_ok = (corr_q_type == GA_TRK_Q_SET_DONE);
      default: begin
        if (eng_kind == KIND_INT) entry_type_ok = (corr_q_type == GA_TRK_Q_INT);
        else if (eng_kind == KIND_DONE)
          entry_type_ok = (corr_q_type >= GA_TRK_Q_START_DONE) && (corr_q_type <= GA_TRK_Q_LATE);
        else entry_type_ok = 1'b0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  wire [6:0] fifo_wr = u_regs.regs_fifo_wr_q;
  wire [6:0] fifo_rd = u_regs.regs_fifo_rd_q;
  wire [6:0] fifo_used = fifo_wr - fifo_rd;

  always @(posedge clk) begin
    if (rst_n) begin
      inv_state : assert (eng_state <= ENG_OVR);
      inv_busy : assert (loop_busy == in_update);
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
      inv_popped :
      assert (!(int_update && eng_state == ENG_MICRO) || (popped == (eng_step > POP_STEP)));
      inv_popped_only : assert (!popped || after_pop || eng_idle);
      inv_popped_late : assert (!after_pop || eng_state == ENG_MICRO || popped);
      inv_open : assert (u_prop.open_q == (after_pop && popped));
      inv_open_chan : assert (!u_prop.open_q || u_prop.open_chan_q == eng_chan);
      inv_open_epoch : assert (!u_prop.open_q || u_prop.open_epoch_q == int_epoch);
      inv_eng_chan : assert (eng_chan < CHANNELS);
      inv_ovr_chan : assert (eng_state != ENG_OVR || u_loop.u_seq.ovr_chan_q < CHANNELS);
      inv_cmd_chan :
      assert (!u_regs.regs_cmd_valid_q || u_regs.regs_cmd_chan_q < CHANNELS);
      inv_cmd_check :
      assert (!apb_hold_q || u_regs.regs_op_bad_q ==
                              ((pwdata[1:0] == GA_TRK_OP_NONE) || (pwdata[13:8] >= CHANNELS)));
      inv_entry_chan : assert (!entry_held || corr_q_chan == eng_chan);
      inv_entry_type : assert (!entry_held || entry_type_ok);
      inv_ovr_state : assert (eng_state != ENG_OVR || u_loop.u_seq.ovr_halt_q);
      inv_ovr_req : assert (!u_loop.u_seq.ovr_req_q || u_loop.u_seq.ovr_halt_q);
      inv_halted : assert (u_prop.halted_q == u_loop.u_seq.ovr_halt_q);
      inv_enables : assert (u_prop.enable_q[CHANNELS-1:0] == ~u_regs.regs_rpt_off_q);
      inv_fifo_bound : assert (u_prop.count_q <= FIFO_DEPTH);
      inv_fifo_used : assert (fifo_used == u_prop.count_q);
      inv_fifo_tail : assert (fifo_wr[INDEX_W-1:0] == u_prop.tail_q);
      inv_drops : assert (u_prop.drops_q == u_regs.regs_drop_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries out of their command's state
  // ---------------------------------------------------------------------------
  // A START_DONE, or a LATE with OP START, acts only on a channel in WAIT,
  // and a STOP_DONE or any other LATE only on one in PULL_IN or TRACK. The
  // idle engine drops any other such entry when no command waits and it is
  // not halted, with no status write and no error. A command held by the
  // interlock keeps the entry offered, again with no status write or error.
  wire head_cmd = corr_q_valid && (corr_q_type >= GA_TRK_Q_START_DONE) &&
      (corr_q_type <= GA_TRK_Q_LATE);
  wire head_start = (corr_q_type == GA_TRK_Q_START_DONE) ||
      ((corr_q_type == GA_TRK_Q_LATE) &&
       (corr_q_data[GA_TRK_QD_OP+:GA_TRK_OP_W] == GA_TRK_OP_START));
  wire head_in_state = head_start ? (head_state == GA_TRK_ST_WAIT) :
      ((head_state == GA_TRK_ST_PULL_IN) || (head_state == GA_TRK_ST_TRACK));
  wire stale_met = regs_enable && eng_idle && !u_loop.u_seq.cmd_start &&
      !u_loop.u_seq.ovr_halt_q && u_loop.u_seq.seq_go && head_cmd && !head_in_state;
  wire stale_drop = stale_met && !regs_cmd_valid;
  wire cmd_work = eng_entry && (eng_kind == KIND_DONE) && !popped && corr_q_valid &&
      ((eng_state == ENG_WRITE) || (eng_state == ENG_REPORT));

  reg stale_q;
  always @(posedge clk) stale_q <= rst_n && stale_met;

  always @(posedge clk) begin
    if (rst_n) begin
      stale_dropped : assert (!stale_drop || loop_q_ready);
      stale_held : assert (!(stale_met && regs_cmd_valid) || !loop_q_ready);
      stale_idle : assert (!stale_q || eng_idle);
      stale_no_error : assert (!stale_q || !loop_err_valid);
      cmd_entry_in_state : assert (!cmd_work || (head_cmd && head_in_state));
    end
  end

  // A live status code holds WAIT, PULL_IN or TRACK, and a dropped entry
  // leaves every code as it was.
  genvar chan;
  generate
    for (chan = 0; chan < CHANNELS; chan = chan + 1) begin : g_code
      wire [3:0] code = {u_loop.u_status.live_q[chan], u_loop.u_status.rest_q[3*chan+:3]};
      reg  [3:0] code_before;

      always @(posedge clk) code_before <= code;

      always @(posedge clk) begin
        if (rst_n) begin
          inv_live_code : assert (!code[3] || code[2:1] != 2'd0);
          stale_no_status : assert (!stale_q || code == code_before);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Cover environment
  // ---------------------------------------------------------------------------
  // Cover runs use CTRL, RPT_EN_LO, DROP_COUNT, RPT_HI, CMD_CODE and CMD
  // alone, with START and STOP as the only commands and no coefficient
  // access, and the correlator sends INT, START_DONE and LATE entries only,
  // so that the solver reaches whole updates within the depth.
  //
  // A START_DONE acts only on a channel that a START has put in WAIT, so a
  // started channel gives at most three reports without an INT: its
  // START_DONE, a LATE or an overrun that makes it LOST, and a STOP. The
  // FIFO of four is therefore full only after two STARTs, so the second
  // drop needs about 94 steps and the dropped prompt report about 163.
`ifdef REPORT_COVER_QUIET
  wire [13:0] quiet_addr = paddr;

  always @(*) begin
    quiet_regs :
    assume (!psel || quiet_addr == GA_TRK_R_CTRL || quiet_addr == GA_TRK_R_RPT_EN_LO ||
                         quiet_addr == GA_TRK_R_DROP_COUNT || quiet_addr == GA_TRK_R_RPT_HI ||
                         quiet_addr == GA_TRK_R_CMD_CODE || quiet_addr == GA_TRK_R_CMD);
    quiet_enable : assume (!(psel && quiet_addr == GA_TRK_R_CTRL) || pwdata[0]);
    quiet_command :
    assume (!(psel && quiet_addr == GA_TRK_R_CMD) || pwdata[1:0] == GA_TRK_OP_START ||
            pwdata[1:0] == GA_TRK_OP_STOP);
    quiet_queue :
    assume (!corr_q_valid || corr_q_type == GA_TRK_Q_INT || corr_q_type == GA_TRK_Q_START_DONE ||
            corr_q_type == GA_TRK_Q_LATE);
  end
`endif

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  // Short runs reach entries dropped at handover and withdrawn entries, long
  // runs whole updates and a full FIFO.
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef REPORT_COVER_LONG
      report_prompt_written : cover (u_prop.push && u_prop.prompt);
      report_prompt_dropped : cover (u_prop.drop && u_prop.prompt);
      report_disabled : cover (u_prop.prompt && !u_prop.keep);
      report_drop_counted : cover (u_prop.drop && u_prop.drops_q == 16'd1);
`else
      report_int_dropped : cover (u_prop.take_drop && !u_prop.halted_q);
      report_overrun_withdrawn : cover (u_prop.halted_q && u_prop.take && eng_idle);
      report_stale_dropped : cover (stale_drop && loop_q_ready);
`endif
    end
  end

endmodule
