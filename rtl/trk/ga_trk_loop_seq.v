// =============================================================================
// ga_trk_loop_seq.v : loop engine sequencer, queue, commands and outputs
// =============================================================================

module ga_trk_loop_seq #(
    parameter integer CHANNELS = 48
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         regs_enable,
    input  wire         buf_ovr,
    input  wire         seq_go,
    input  wire         corr_q_valid,
    output wire         loop_q_ready,
    input  wire [  2:0] corr_q_type,
    input  wire [  5:0] corr_q_chan,
    input  wire         corr_q_cfg,
    input  wire [ 31:0] corr_q_epoch,
    input  wire [169:0] corr_q_data,
    input  wire         regs_cmd_valid,
    output wire         loop_cmd_ready,
    input  wire [  1:0] regs_cmd_op,
    input  wire [  5:0] regs_cmd_chan,
    input  wire         cmd_hold,
    output wire         loop_err_valid,
    output wire [  1:0] loop_err_code,
    output wire [  5:0] loop_err_chan,
    output wire         loop_out_valid,
    input  wire         regs_out_ready,
    output wire [  1:0] loop_out_type,
    output wire [  5:0] loop_out_chan,
    output wire [  1:0] loop_out_row,
    output wire [ 63:0] loop_out_data,
    output wire         loop_busy,
    output reg          st_we,
    output reg  [  5:0] st_chan,
    output reg  [  2:0] st_state,
    output reg  [  1:0] st_reason,
    output reg          st_outst,
    output reg  [  5:0] sel_chan,
    input  wire [  2:0] sel_state,
    input  wire [  1:0] sel_reason,
    input  wire         sel_outst,
    output wire         eng_idle,
    output wire [  5:0] eng_chan,
    output wire         eng_cfg,
    output wire [  6:0] eng_step,
    output wire         micro_start,
    output wire         micro_int,
    output wire         int_take,
    output wire         int_ready,
    output wire         space_read,
    output wire         nx_track,
    output wire         cmd_start,
    output wire [  1:0] eng_kind,
    output wire         eng_cmd,
    output wire         int_hold,
    output reg          write_go,
    output wire         write_run,
    output reg  [  1:0] ctl_first,
    output reg  [  1:0] ctl_last,
    output reg          ctl_skip,
    input  wire         write_end,
    input  wire         ctl1_got,
    input  wire         path_wait,
    input  wire         path_last,
    input  wire         arith_done,
    input  wire         lost,
    input  wire         flip,
    input  wire [ 15:0] int_ps,
    input  wire [ 15:0] int_qs
);

  `include "ga_trk_defs.vh"

  localparam integer TYPE_W = GA_TRK_QTYPE_W;
  localparam integer CHAN_W = GA_TRK_CHAN_W;
  localparam integer EPOCH_W = GA_TRK_EPOCH_W;
  localparam integer WORD_W = GA_TRK_WORD_W;
  localparam integer STATE_W = GA_TRK_STATE_W;
  localparam integer REASON_W = GA_TRK_REASON_W;
  localparam integer ROW_W = GA_TRK_ROW_W;
  localparam integer DW = GA_TRK_RAM_DW;
  localparam integer STEP_W = 7;

  localparam [3:0] ENG_IDLE = 4'd0;
  localparam [3:0] ENG_MICRO = 4'd1;
  localparam [3:0] ENG_INT_SEL = 4'd2;
  localparam [3:0] ENG_INT_SPACE = 4'd3;
  localparam [3:0] ENG_WRITE = 4'd4;
  localparam [3:0] ENG_REPORT = 4'd5;
  localparam [3:0] ENG_SNAP = 4'd6;
  localparam [3:0] ENG_SET_DONE = 4'd7;
  localparam [3:0] ENG_OVR = 4'd8;

  localparam [1:0] KIND_INT = 2'd0;
  localparam [1:0] KIND_START = 2'd1;
  localparam [1:0] KIND_CMD = 2'd2;
  localparam [1:0] KIND_DONE = 2'd3;

  localparam integer LAST_CHAN_I = CHANNELS - 1;
  localparam [CHAN_W-1:0] LAST_CHAN = LAST_CHAN_I[CHAN_W-1:0];

  function running;
    input [STATE_W-1:0] state;
    begin
      running = (state == GA_TRK_ST_PULL_IN) || (state == GA_TRK_ST_TRACK);
    end
  endfunction

  function stopped;
    input [STATE_W-1:0] state;
    begin
      stopped = (state == GA_TRK_ST_IDLE) || (state == GA_TRK_ST_LOST);
    end
  endfunction

  wire                bank_clear = ~regs_enable;

  // ---------------------------------------------------------------------------
  // Engine registers
  // ---------------------------------------------------------------------------
  reg  [         3:0] eng_state_q;
  reg  [         1:0] eng_kind_q;
  reg                 eng_entry_q;
  reg                 eng_cmd_q;
  reg  [  CHAN_W-1:0] eng_chan_q;
  reg                 eng_cfg_q;
  reg  [  STEP_W-1:0] eng_step_q;
  reg  [  CHAN_W-1:0] ovr_chan_q;
  reg                 ovr_req_q;
  reg                 ovr_halt_q;
  reg                 loop_busy_q;

  reg  [ STATE_W-1:0] nx_state_q;
  reg  [REASON_W-1:0] nx_reason_q;
  reg                 nx_outst_q;
  reg                 nx_prompt_q;
  reg  [        18:0] int_epoch_q;
  reg                 q_pop;
  wire                q_discard;

  assign eng_idle    = (eng_state_q == ENG_IDLE);
  assign eng_chan    = eng_chan_q;
  assign eng_cfg     = eng_cfg_q;
  assign eng_step    = eng_step_q;
  assign micro_start = (eng_state_q == ENG_MICRO) && (eng_kind_q == KIND_START);
  assign micro_int   = (eng_state_q == ENG_MICRO) && (eng_kind_q != KIND_START);
  assign int_ready   = arith_done & ctl1_got;
  assign space_read  = (eng_state_q == ENG_INT_SEL);
  assign nx_track    = (nx_state_q == GA_TRK_ST_TRACK);
  assign eng_kind    = eng_kind_q;
  assign eng_cmd     = eng_cmd_q;

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  // The correlator holds an entry with its fields until it is taken, so the
  // engine works on the offered entry in place and takes it once it is done
  // with its payload. An INT is taken at step 2 of its update, when the
  // CORDIC and the magnitudes have their inputs and its prompts, epoch and
  // CONFIG flag are in the engine. After an overrun the idle engine takes
  // and drops every entry until the bank is cleared.
  wire [TYPE_W-1:0] head_type = corr_q_type;
  wire [CHAN_W-1:0] head_chan = corr_q_chan;
  wire              head_valid = corr_q_valid & ~ovr_halt_q;

  assign q_discard = bank_clear | (ovr_halt_q & eng_idle);
  assign loop_q_ready = q_pop | q_discard;

  // ---------------------------------------------------------------------------
  // Channel selection
  // ---------------------------------------------------------------------------
  // An INT under update holds its channel from the correlator until the
  // report, long after it has left the queue.
  assign int_hold = (eng_kind_q == KIND_INT) && eng_entry_q &&
      ((eng_state_q == ENG_MICRO) || (eng_state_q == ENG_INT_SEL) ||
       (eng_state_q == ENG_INT_SPACE) || (eng_state_q == ENG_WRITE) ||
       (eng_state_q == ENG_REPORT));

  // A command whose channel's control rows the correlator is reading waits
  // for the last of them, and the idle engine waits with it (4.1).
  wire cmd_ask = regs_cmd_valid & eng_idle & ~ovr_req_q & ~bank_clear & seq_go;

  assign cmd_start = cmd_ask & ~cmd_hold;

  always @(*) begin
    if (eng_idle) begin
      sel_chan = cmd_start ? regs_cmd_chan : head_chan;
    end else if (eng_state_q == ENG_OVR) begin
      sel_chan = ovr_chan_q;
    end else begin
      sel_chan = eng_chan_q;
    end
  end

  wire sel_live = ~stopped(sel_state);
  wire sel_track = (sel_state == GA_TRK_ST_TRACK);

  // ---------------------------------------------------------------------------
  // Withdrawn entry
  // ---------------------------------------------------------------------------
  // An overrun clears the correlator's queue register, so an entry can
  // vanish before it is taken. The engine then drops it and returns to
  // idle, where the overrun is handled. In the cycle it vanishes no row
  // write, output, status write or error of the entry goes out, because the
  // interlock no longer holds the channel from the correlator.
  reg entry_popped_q;
  wire entry_gone = eng_entry_q && !eng_idle && (eng_state_q != ENG_OVR) && !entry_popped_q &&
      !corr_q_valid;

  assign write_run = (eng_state_q == ENG_WRITE) && !entry_gone;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_popped_q <= 1'b0;
    end else if (bank_clear || eng_idle || entry_gone) begin
      entry_popped_q <= 1'b0;
    end else if (q_pop) begin
      entry_popped_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  // The output is driven from the engine's own registers and the offered
  // entry, which hold until the registers unit takes it.
  reg out_valid;
  reg [1:0] out_type;
  reg [CHAN_W-1:0] out_chan;
  reg [ROW_W-1:0] out_row;
  reg [DW-1:0] out_data;

  assign loop_out_valid = out_valid;
  assign loop_out_type  = out_type;
  assign loop_out_chan  = out_chan;
  assign loop_out_row   = out_row;
  assign loop_out_data  = out_data;

  wire [DW-1:0] report_word = {
    eng_chan_q,
    nx_reason_q,
    nx_state_q,
    nx_prompt_q,
    nx_state_q != sel_state,
    nx_prompt_q ? int_epoch_q : {GA_TRK_RPT_EPOCH_W{1'b0}},
    nx_prompt_q ? int_qs : 16'd0,
    nx_prompt_q ? int_ps : 16'd0
  };

  wire [DW-1:0] overrun_word = {
    ovr_chan_q, GA_TRK_RS_OVERRUN, GA_TRK_ST_LOST, 1'b0, 1'b1, {GA_TRK_RPT_EPOCH_W{1'b0}}, 32'd0
  };

  // Snapshot rows, words 0 to 7 of the measurement window in pairs
  reg [DW-1:0] snap_row;

  always @(*) begin
    case (eng_step_q[ROW_W-1:0])
      2'd0: begin
        snap_row = {13'd0, sel_state, 6'd0, corr_q_data[GA_TRK_QD_CHIP+:10], corr_q_epoch};
      end
      2'd1: snap_row = {corr_q_data[GA_TRK_QD_CODE+:WORD_W], corr_q_data[GA_TRK_QD_FRAC+:WORD_W]};
      2'd2:
      snap_row = {corr_q_data[GA_TRK_QD_CYCLES+:WORD_W], corr_q_data[GA_TRK_QD_PHASE+:WORD_W]};
      default: snap_row = {32'd0, corr_q_data[GA_TRK_QD_CARR+:WORD_W]};
    endcase
  end

  always @(*) begin
    out_valid = 1'b0;
    out_type  = GA_TRK_O_REPORT;
    out_chan  = eng_chan_q;
    out_row   = {ROW_W{1'b0}};
    out_data  = report_word;
    case (eng_state_q)
      ENG_REPORT: out_valid = !entry_gone;
      ENG_SNAP: begin
        out_valid = !entry_gone;
        out_type  = GA_TRK_O_MEAS;
        out_row   = eng_step_q[ROW_W-1:0];
        out_data  = snap_row;
      end
      ENG_SET_DONE: begin
        out_valid = !entry_gone;
        out_type  = GA_TRK_O_SET_DONE;
        out_chan  = {CHAN_W{1'b0}};
        out_data  = {DW{1'b0}};
      end
      ENG_OVR: begin
        out_valid = sel_live;
        out_chan  = ovr_chan_q;
        out_data  = overrun_word;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Command check
  // ---------------------------------------------------------------------------
  wire cmd_ch_stopped = stopped(sel_state);
  wire cmd_ch_running = running(sel_state);
  wire cmd_ch_lost = (sel_state == GA_TRK_ST_LOST);

  // A command that only changes the status, or is refused, is taken at once.
  // A START, STOP or CONFIG that writes control rows is taken with its last
  // row write, so its fields are read from the registers unit until then.
  reg cmd_keep;
  wire cmd_done = (eng_state_q == ENG_WRITE) && write_end &&
      ((eng_kind_q == KIND_START) || (eng_kind_q == KIND_CMD));

  assign loop_cmd_ready = (cmd_start & ~cmd_keep) | cmd_done | bank_clear;

  reg err_valid_q;
  reg [1:0] err_code_q;
  reg [CHAN_W-1:0] err_chan_q;
  reg err_set;
  reg [1:0] err_code;
  reg [CHAN_W-1:0] err_chan;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_code_q  <= 2'd0;
      err_chan_q  <= {CHAN_W{1'b0}};
    end else begin
      err_valid_q <= err_set & ~bank_clear;
      if (err_set) begin
        err_code_q <= err_code;
        err_chan_q <= err_chan;
      end
    end
  end

  assign loop_err_valid = err_valid_q;
  assign loop_err_code  = err_code_q;
  assign loop_err_chan  = err_chan_q;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  reg [3:0] eng_next;
  reg [1:0] kind_next;
  reg entry_next;
  reg cmd_next;
  reg [CHAN_W-1:0] chan_next;
  reg [STATE_W-1:0] nx_state;
  reg [REASON_W-1:0] nx_reason;
  reg nx_outst;
  reg nx_prompt;
  reg nx_load;

  wire [STATE_W-1:0] lock_state = lost ? GA_TRK_ST_LOST :
      (flip ? (sel_track ? GA_TRK_ST_PULL_IN : GA_TRK_ST_TRACK) : sel_state);

  // An idle engine drops, without regard to corr_q_valid, an INT of a
  // channel that is no longer running and an unknown entry. A START_DONE,
  // STOP_DONE or LATE is dropped unless the channel is still in the state
  // that its command left it in, WAIT for a START and PULL_IN or TRACK for a
  // STOP or CONFIG. A channel made LOST by an INT can still have such an
  // entry behind it, and a START taken in between must not meet it.
  wire head_start_entry = (head_type == GA_TRK_Q_START_DONE) ||
      ((head_type == GA_TRK_Q_LATE) && (corr_q_data[GA_TRK_QD_OP+:GA_TRK_OP_W] == GA_TRK_OP_START));
  wire head_run_entry = (head_type <= GA_TRK_Q_LATE) && !head_start_entry;
  wire idle_drop = eng_idle && !ovr_req_q && !cmd_ask && seq_go &&
      ((head_start_entry && (sel_state != GA_TRK_ST_WAIT)) ||
       (head_run_entry && !running(
      sel_state
  )) || (head_type > GA_TRK_Q_SET_DONE));

  always @(*) begin
    eng_next   = eng_state_q;
    kind_next  = eng_kind_q;
    entry_next = eng_entry_q;
    cmd_next   = eng_cmd_q;
    chan_next  = eng_chan_q;
    nx_state   = nx_state_q;
    nx_reason  = nx_reason_q;
    nx_outst   = nx_outst_q;
    nx_prompt  = nx_prompt_q;
    nx_load    = 1'b0;
    ctl_first  = 2'd0;
    ctl_last   = 2'd0;
    ctl_skip   = 1'b0;
    write_go   = 1'b0;
    q_pop      = 1'b0;
    st_we      = 1'b0;
    st_chan    = eng_chan_q;
    st_state   = nx_state_q;
    st_reason  = nx_reason_q;
    st_outst   = nx_outst_q;
    err_set    = 1'b0;
    err_code   = GA_TRK_ERR_STATE;
    err_chan   = regs_cmd_chan;
    cmd_keep   = 1'b0;

    case (eng_state_q)
      ENG_IDLE: begin
        q_pop = idle_drop;
        if (ovr_req_q) begin
          eng_next = ENG_OVR;
        end else if (cmd_start) begin
          chan_next = regs_cmd_chan;
          st_chan   = regs_cmd_chan;
          if (sel_outst) begin
            err_set  = 1'b1;
            err_code = GA_TRK_ERR_OUTSTANDING;
          end else if (regs_cmd_op == GA_TRK_OP_START && !cmd_ch_stopped) begin
            err_set = 1'b1;
          end else if (regs_cmd_op == GA_TRK_OP_STOP && cmd_ch_stopped) begin
            st_we     = 1'b1;
            st_state  = GA_TRK_ST_IDLE;
            st_reason = GA_TRK_RS_NONE;
            st_outst  = 1'b0;
            if (cmd_ch_lost) begin
              st_we      = 1'b0;
              nx_load    = 1'b1;
              nx_state   = GA_TRK_ST_IDLE;
              nx_reason  = GA_TRK_RS_NONE;
              nx_outst   = 1'b0;
              nx_prompt  = 1'b0;
              entry_next = 1'b0;
              cmd_next   = 1'b1;
              eng_next   = ENG_REPORT;
            end
          end else if (regs_cmd_op == GA_TRK_OP_CONFIG && !cmd_ch_running) begin
            err_set = 1'b1;
          end else if (regs_cmd_op == GA_TRK_OP_START) begin
            st_we      = 1'b1;
            st_state   = GA_TRK_ST_WAIT;
            st_reason  = GA_TRK_RS_NONE;
            st_outst   = 1'b1;
            kind_next  = KIND_START;
            entry_next = 1'b0;
            cmd_next   = 1'b1;
            cmd_keep   = 1'b1;
            eng_next   = ENG_MICRO;
          end else if (regs_cmd_op != GA_TRK_OP_NONE) begin
            st_we      = 1'b1;
            st_state   = sel_state;
            st_reason  = sel_reason;
            st_outst   = 1'b1;
            kind_next  = KIND_CMD;
            entry_next = 1'b0;
            cmd_next   = 1'b1;
            cmd_keep   = 1'b1;
            write_go   = 1'b1;
            ctl_first  = 2'd1;
            ctl_last   = 2'd2;
            eng_next   = ENG_WRITE;
          end
        end else if (head_valid && seq_go && !cmd_ask && !idle_drop) begin
          chan_next  = head_chan;
          entry_next = 1'b1;
          cmd_next   = 1'b0;
          nx_load    = 1'b1;
          nx_state   = sel_state;
          nx_reason  = sel_reason;
          nx_outst   = 1'b0;
          nx_prompt  = 1'b0;
          case (head_type)
            GA_TRK_Q_START_DONE: begin
              kind_next = KIND_DONE;
              nx_state  = GA_TRK_ST_PULL_IN;
              nx_reason = GA_TRK_RS_NONE;
              write_go  = 1'b1;
              ctl_first = 2'd1;
              ctl_last  = 2'd2;
              eng_next  = ENG_WRITE;
            end
            GA_TRK_Q_STOP_DONE: begin
              kind_next = KIND_DONE;
              nx_state  = GA_TRK_ST_IDLE;
              nx_reason = GA_TRK_RS_NONE;
              write_go  = 1'b1;
              ctl_first = 2'd1;
              ctl_last  = 2'd2;
              eng_next  = ENG_WRITE;
            end
            GA_TRK_Q_LATE: begin
              kind_next = KIND_DONE;
              nx_state  = running(sel_state) ? GA_TRK_ST_LOST : GA_TRK_ST_IDLE;
              nx_reason = GA_TRK_RS_LATE;
              write_go  = 1'b1;
              ctl_first = 2'd1;
              ctl_last  = 2'd2;
              eng_next  = ENG_WRITE;
            end
            GA_TRK_Q_SNAP: begin
              eng_next = ENG_SNAP;
            end
            GA_TRK_Q_SET_DONE: begin
              eng_next = ENG_SET_DONE;
            end
            default: begin
              kind_next = KIND_INT;
              nx_prompt = 1'b1;
              eng_next  = ENG_MICRO;
            end
          endcase
        end
      end

      ENG_MICRO: begin
        q_pop = micro_int && (eng_step_q == 7'd2);
        if (path_last && micro_start) begin
          write_go  = 1'b1;
          ctl_first = 2'd0;
          ctl_last  = 2'd2;
          eng_next  = ENG_WRITE;
        end else if (path_last) begin
          nx_load  = 1'b1;
          nx_state = lock_state;
          if (lost) begin
            nx_reason = GA_TRK_RS_WEAK;
            nx_outst  = 1'b0;
          end else begin
            nx_outst = eng_cfg_q ? 1'b0 : sel_outst;
          end
          eng_next = ENG_INT_SEL;
        end
      end

      ENG_INT_SEL: begin
        eng_next = ENG_INT_SPACE;
      end

      ENG_INT_SPACE: begin
        write_go  = 1'b1;
        ctl_first = 2'd0;
        ctl_last  = eng_cfg_q ? 2'd2 : 2'd1;
        ctl_skip  = (nx_state_q == GA_TRK_ST_LOST);
        eng_next  = ENG_WRITE;
      end

      ENG_WRITE: begin
        if (write_end) begin
          if (eng_kind_q == KIND_START || eng_kind_q == KIND_CMD) begin
            cmd_next = 1'b0;
            eng_next = ENG_IDLE;
          end else begin
            eng_next = ENG_REPORT;
          end
        end
      end

      // A LATE sets its error with its report, so an overrun that withdraws
      // the entry first leaves no error behind.
      ENG_REPORT: begin
        if (regs_out_ready && !entry_gone) begin
          st_we    = 1'b1;
          q_pop    = eng_entry_q && (eng_kind_q == KIND_DONE);
          err_set  = eng_entry_q && (eng_kind_q == KIND_DONE) && (nx_reason_q == GA_TRK_RS_LATE);
          err_code = GA_TRK_ERR_LATE;
          err_chan = eng_chan_q;
          cmd_next = 1'b0;
          eng_next = ENG_IDLE;
        end
      end

      ENG_SNAP: begin
        if (regs_out_ready && !entry_gone) begin
          if (eng_step_q[ROW_W-1:0] == 2'd3) begin
            q_pop    = 1'b1;
            eng_next = ENG_IDLE;
          end
        end
      end

      ENG_SET_DONE: begin
        if (regs_out_ready && !entry_gone) begin
          q_pop    = 1'b1;
          eng_next = ENG_IDLE;
        end
      end

      ENG_OVR: begin
        st_chan   = ovr_chan_q;
        st_state  = GA_TRK_ST_LOST;
        st_reason = GA_TRK_RS_OVERRUN;
        st_outst  = 1'b0;
        if (!sel_live || regs_out_ready) begin
          st_we = sel_live;
          if (ovr_chan_q == LAST_CHAN) begin
            eng_next = ENG_IDLE;
          end
        end
      end

      default: begin
        eng_next = ENG_IDLE;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sequencer registers
  // ---------------------------------------------------------------------------
  wire step_hold = path_wait || (eng_state_q == ENG_SNAP && !regs_out_ready);

  assign int_take = eng_idle && (eng_next == ENG_MICRO) && (kind_next == KIND_INT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state_q <= ENG_IDLE;
      eng_kind_q  <= KIND_INT;
      eng_entry_q <= 1'b0;
      eng_cmd_q   <= 1'b0;
      eng_chan_q  <= {CHAN_W{1'b0}};
      eng_cfg_q   <= 1'b0;
      eng_step_q  <= {STEP_W{1'b0}};
      ovr_chan_q  <= {CHAN_W{1'b0}};
      ovr_req_q   <= 1'b0;
      ovr_halt_q  <= 1'b0;
      loop_busy_q <= 1'b0;
      nx_state_q  <= GA_TRK_ST_IDLE;
      nx_reason_q <= GA_TRK_RS_NONE;
      nx_outst_q  <= 1'b0;
      nx_prompt_q <= 1'b0;
    end else if (bank_clear) begin
      eng_state_q <= ENG_IDLE;
      eng_entry_q <= 1'b0;
      eng_cmd_q   <= 1'b0;
      eng_step_q  <= {STEP_W{1'b0}};
      ovr_req_q   <= 1'b0;
      ovr_halt_q  <= 1'b0;
      loop_busy_q <= 1'b0;
    end else begin
      eng_state_q <= eng_next;
      eng_kind_q  <= kind_next;
      eng_entry_q <= entry_next;
      eng_cmd_q   <= cmd_next;
      eng_chan_q  <= chan_next;

      if (nx_load) begin
        nx_state_q  <= nx_state;
        nx_reason_q <= nx_reason;
        nx_outst_q  <= nx_outst;
        nx_prompt_q <= nx_prompt;
      end

      // Overrun request and halt
      if (buf_ovr) begin
        ovr_req_q  <= 1'b1;
        ovr_halt_q <= 1'b1;
      end else if (eng_idle && ovr_req_q) begin
        ovr_req_q <= 1'b0;
      end

      // Step counter, cleared on every state change
      if (eng_next != eng_state_q) begin
        eng_step_q <= {STEP_W{1'b0}};
      end else if (!(&eng_step_q) && !step_hold) begin
        eng_step_q <= eng_step_q + 1'b1;
      end

      if (eng_idle && ovr_req_q) begin
        ovr_chan_q <= {CHAN_W{1'b0}};
      end else if (eng_state_q == ENG_OVR && (!sel_live || regs_out_ready)) begin
        ovr_chan_q <= ovr_chan_q + 1'b1;
      end

      // Start of an update or a START
      if (int_take) begin
        loop_busy_q <= 1'b1;
        eng_cfg_q   <= corr_q_cfg;
      end else if (eng_idle && eng_next == ENG_MICRO) begin
        eng_cfg_q <= 1'b0;
      end

      if (eng_state_q == ENG_WRITE && write_end && eng_kind_q == KIND_INT) begin
        loop_busy_q <= 1'b0;
      end

      if (entry_gone) begin
        eng_state_q <= ENG_IDLE;
        eng_entry_q <= 1'b0;
        eng_step_q  <= {STEP_W{1'b0}};
        loop_busy_q <= 1'b0;
      end
    end
  end

  // Epoch of the INT under update
  always @(posedge clk) begin
    if (int_take) int_epoch_q <= corr_q_epoch[GA_TRK_RPT_EPOCH_W-1:0];
  end

  assign loop_busy = loop_busy_q;

  wire seq_unused = ^corr_q_epoch[EPOCH_W-1:GA_TRK_RPT_EPOCH_W];

endmodule
