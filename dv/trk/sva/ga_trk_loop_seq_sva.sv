// =============================================================================
// ga_trk_loop_seq_sva.sv : loop engine sequencer and in-place queue checks
// =============================================================================

module ga_trk_loop_seq_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       regs_enable,
    input logic       buf_ovr,
    input logic       seq_go,
    input logic       corr_q_valid,
    input logic       loop_q_ready,
    input logic [2:0] corr_q_type,
    input logic [1:0] corr_q_op,
    input logic       regs_cmd_valid,
    input logic       loop_cmd_ready,
    input logic       cmd_start,
    input logic       eng_idle,
    input logic       eng_entry,
    input logic [1:0] eng_kind,
    input logic       ovr_halt,
    input logic       micro_int,
    input logic       micro_start,
    input logic [6:0] eng_step,
    input logic       int_take,
    input logic       q_pop,
    input logic       q_discard,
    input logic       path_last,
    input logic       loop_busy,
    input logic [2:0] sel_state,
    input logic [3:0] eng_state
);

  localparam logic [2:0] Q_INT = 3'd0;
  localparam logic [2:0] Q_START_DONE = 3'd1;
  localparam logic [2:0] Q_LATE = 3'd3;
  localparam logic [1:0] OP_START = 2'd1;
  localparam logic [2:0] ST_WAIT = 3'd1;
  localparam logic [2:0] ST_PULL_IN = 3'd2;
  localparam logic [2:0] ST_TRACK = 3'd3;
  localparam logic [3:0] ENG_WRITE = 4'd4;
  localparam logic [3:0] ENG_REPORT = 4'd5;
  localparam logic [1:0] KIND_DONE = 2'd3;
  localparam int STEP_LAST = 127;

  logic sva_reset_seen = 1'b0;
  logic sva_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_reset_seen <= 1'b1;
  end

  assign sva_rst_n = rst_n & sva_reset_seen;

  // ---------------------------------------------------------------------------
  // Entry under work
  // ---------------------------------------------------------------------------
  // An entry is worked on while the correlator still offers it, and it is
  // taken once, before the engine is idle again.
  logic sva_taken;
  logic sva_ovr;

  // After an overrun the correlator withdraws its entry, and the engine
  // drops an entry it had not yet taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_ovr <= 1'b0;
    else if (!regs_enable) sva_ovr <= 1'b0;
    else if (buf_ovr) sva_ovr <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_taken <= 1'b0;
    end else if (!regs_enable || eng_idle) begin
      sva_taken <= 1'b0;
    end else if (q_pop && corr_q_valid) begin
      sva_taken <= 1'b1;
    end
  end

  a_entry_offered :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(regs_enable && eng_entry && !eng_idle && !sva_taken) || corr_q_valid || sva_ovr);

  a_pop_once :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(q_pop && !eng_idle) || !sva_taken);

  a_int_taken_early :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(micro_int && eng_entry && eng_step > 7'd2) || sva_taken);

  a_int_take_offered :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !int_take || (corr_q_valid && corr_q_type == Q_INT));

  // The idle engine takes only the entries it drops.
  a_idle_take_drops :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      loop_q_ready && corr_q_valid && eng_idle && regs_enable |=> !regs_enable || eng_idle);

  a_discard_idle :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(q_discard && regs_enable) || eng_idle);

  // ---------------------------------------------------------------------------
  // Entries out of their command's state
  // ---------------------------------------------------------------------------
  // A START_DONE, or a LATE with OP START, belongs to a channel in WAIT, and
  // a STOP_DONE or any other LATE to one in PULL_IN or TRACK. The idle
  // engine reads the state of the offered entry's channel when it starts no
  // command and is not halted. With no command waiting it drops the entry if
  // the channel is in any other state. A command held by the interlock keeps
  // the entry offered and the engine idle.
  wire sva_head_cmd = corr_q_valid && (corr_q_type >= Q_START_DONE) && (corr_q_type <= Q_LATE);
  wire sva_head_start = (corr_q_type == Q_START_DONE) ||
      ((corr_q_type == Q_LATE) && (corr_q_op == OP_START));
  wire sva_head_in_state = sva_head_start ? (sel_state == ST_WAIT) :
      ((sel_state == ST_PULL_IN) || (sel_state == ST_TRACK));
  wire sva_stale_met = regs_enable && eng_idle && !cmd_start && !ovr_halt && sva_head_cmd &&
      !sva_head_in_state;
  wire sva_stale_entry = sva_stale_met && !regs_cmd_valid;

  a_stale_entry_dropped :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(sva_stale_entry && seq_go) || loop_q_ready);

  a_stale_entry_idle :
  assert property (@(posedge clk) disable iff (!sva_rst_n) sva_stale_met |=> eng_idle);

  a_stale_entry_held :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(sva_stale_met && regs_cmd_valid) || !loop_q_ready);

  // The status of the channel is written only with the report at the end of
  // the work on an entry, so the state read during the work is the one the
  // entry met when it was taken up.
  wire sva_cmd_work = regs_enable && eng_entry && (eng_kind == KIND_DONE) && corr_q_valid &&
      ((eng_state == ENG_WRITE) || (eng_state == ENG_REPORT));

  a_cmd_entry_in_state :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !sva_cmd_work || (sva_head_cmd && sva_head_in_state));

  c_stale_entry_dropped :
  cover property (@(posedge clk) disable iff (!sva_rst_n)
      sva_stale_entry && seq_go && loop_q_ready);

  c_stale_entry_dropped_wait :
  cover property (@(posedge clk) disable iff (!sva_rst_n)
      sva_stale_entry && seq_go && loop_q_ready && (sel_state == ST_WAIT));

  c_late_start_acts :
  cover property (@(posedge clk) disable iff (!sva_rst_n)
      sva_cmd_work && (eng_state == ENG_REPORT) && q_pop && (corr_q_type == Q_LATE) &&
      (corr_q_op == OP_START));

  // ---------------------------------------------------------------------------
  // Start after the coefficient rows are cleared
  // ---------------------------------------------------------------------------
  a_wait_for_coef :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(!seq_go && regs_enable) || (eng_idle && !loop_cmd_ready && !cmd_start && !q_pop));

  // ---------------------------------------------------------------------------
  // Microcode steps
  // ---------------------------------------------------------------------------
  a_step_range :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(micro_int || micro_start) || (int'(eng_step) < STEP_LAST));

  a_last_ends :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      path_last && regs_enable |=> !regs_enable || !(micro_int || micro_start));

  a_busy_int :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !micro_int || loop_busy);

endmodule

bind ga_trk_loop_seq ga_trk_loop_seq_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_enable   (regs_enable),
    .buf_ovr       (buf_ovr),
    .seq_go        (seq_go),
    .corr_q_valid  (corr_q_valid),
    .loop_q_ready  (loop_q_ready),
    .corr_q_type   (corr_q_type),
    .corr_q_op     (corr_q_data[GA_TRK_QD_OP+:GA_TRK_OP_W]),
    .regs_cmd_valid(regs_cmd_valid),
    .loop_cmd_ready(loop_cmd_ready),
    .cmd_start      (cmd_start),
    .eng_idle      (eng_idle),
    .eng_entry     (eng_entry_q),
    .eng_kind      (eng_kind_q),
    .ovr_halt      (ovr_halt_q),
    .micro_int     (micro_int),
    .micro_start   (micro_start),
    .eng_step      (eng_step),
    .int_take      (int_take),
    .q_pop         (q_pop),
    .q_discard     (q_discard),
    .path_last     (path_last),
    .loop_busy     (loop_busy),
    .sel_state     (sel_state),
    .eng_state     (eng_state_q)
);
