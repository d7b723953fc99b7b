// =============================================================================
// tb_trk_tests_gap.svh : tests of untested tracking bank cases
// =============================================================================

// Queue state at each overrun. The names are those of the unit handshakes in
// the design specification (9.1).
int ovr_count = 0;
bit ovr_q_valid = 1'b0;

always @(posedge clk) begin
  if (mon_on && u_dut.buf_ovr) begin
    ovr_count++;
    ovr_q_valid = u_dut.corr_q_valid;
  end
end

// Command port and loop engine at each bank clear, by the same names
int clear_count = 0;
bit clear_cmd_valid = 1'b0;
bit clear_busy = 1'b0;
bit enable_last = 1'b0;
bit cmd_valid_last = 1'b0;
bit busy_last = 1'b0;

always @(posedge clk) begin
  if (mon_on && enable_last && !u_dut.regs_enable) begin
    clear_count++;
    clear_cmd_valid = cmd_valid_last;
    clear_busy = busy_last;
  end
  enable_last = u_dut.regs_enable;
  cmd_valid_last = u_dut.regs_cmd_valid;
  busy_last = u_dut.loop_busy;
end

// Wait states of COEF accesses
int coef_wait_run = 0;
int coef_wait_max[2] = '{0, 0};

always @(negedge clk) begin
  if (psel && penable && paddr >= GA_TRK_R_COEF && paddr < 14'h180) begin
    if (pready) begin
      if (coef_wait_run > coef_wait_max[pwrite]) coef_wait_max[pwrite] = coef_wait_run;
      coef_wait_run = 0;
    end else coef_wait_run++;
  end else coef_wait_run = 0;
end

// Queue entries the loop engine takes, the correlator's control row reads,
// its row 0 requests and the command takes, by the names of the unit
// handshakes (design specification 9.1), sampled in the middle of the cycle
typedef struct {
  longint at;
  int     block;
  int     kind;
  int     chan;
} q_take_t;

typedef struct {
  longint at;
  int     block;
  int     chan;
  bit     gnt;
  bit     live;
} row0_ask_t;

q_take_t   q_takes[$];
row0_ask_t row0_asks[$];
bit        q_log = 1'b0;
int        handovers = 0;
longint    handover_at = -1;
longint    ctl_read_at[GA_TRK_CHANNELS];
longint    cmd_take_at = -1;
int        cmd_take_chan = -1;

always @(negedge clk) begin
  if (mon_on) begin
    if (u_dut.buf_blk_valid) begin
      handovers++;
      handover_at = cycle;
    end
    if (q_log && u_dut.corr_q_valid && u_dut.loop_q_ready)
      q_takes.push_back('{cycle, handovers, int'(u_dut.corr_q_type), int'(u_dut.corr_q_chan)});
    if (q_log && u_dut.corr_ctl_req && u_dut.corr_ctl_addr[1:0] == 2'd0)
      row0_asks.push_back('{cycle, handovers, int'(u_dut.corr_ctl_addr[7:2]), u_dut.loop_ctl_gnt,
                            u_dut.u_loop.loop_live[u_dut.corr_ctl_addr[7:2]]});
    if (u_dut.corr_ctl_req && u_dut.loop_ctl_gnt) ctl_read_at[u_dut.corr_ctl_addr[7:2]] = cycle;
    if (u_dut.regs_cmd_valid && u_dut.loop_cmd_ready) begin
      cmd_take_at   = cycle;
      cmd_take_chan = int'(u_dut.regs_cmd_chan);
    end
  end
end

// Queue takes and loop engine at the overrun of trk_gap_ovr_write. The
// handshake names are those of the design specification (9.1), the engine
// fields those that ga_trk_loop_sva and update_rule_formal name, and the
// control RAM port the one the row 0 monitor watches. eng_rows counts the
// control rows the engine has written since it left idle, the cycle's own
// write included at the overrun.
// verilog_format: off
localparam [3:0] ENG_ST_WRITE   = 4'd4;
localparam [1:0] ENG_KIND_INT   = 2'd0;
// verilog_format: on

bit     oq_on = 1'b0;
bit     oq_ovr = 1'b0;
int     oq_type[$];
int     oq_chan[$];
int     eng_rows = 0;
bit     ov_valid = 1'b0;
int     ov_type = -1;
int     ov_chan = -1;
int     ov_state = 0;
int     ov_kind = 0;
bit     ov_entry = 1'b0;
bit     ov_idle = 1'b1;
int     ov_eng_chan = -1;
int     ov_rows = 0;
bit     eng_trace = 1'b0;

always @(posedge clk) begin
  bit row_write;
  row_write = u_dut.u_ctl_ram.ram_en && u_dut.u_ctl_ram.ram_we;
  if (mon_on && oq_on && !oq_ovr) begin
    if (u_dut.corr_q_valid && u_dut.loop_q_ready) begin
      oq_type.push_back(int'(u_dut.corr_q_type));
      oq_chan.push_back(int'(u_dut.corr_q_chan));
    end
    if (u_dut.buf_ovr) begin
      oq_ovr = 1'b1;
      ov_valid = u_dut.corr_q_valid;
      ov_type = int'(u_dut.corr_q_type);
      ov_chan = int'(u_dut.corr_q_chan);
      ov_state = int'(u_dut.u_loop.u_seq.eng_state_q);
      ov_kind = int'(u_dut.u_loop.u_seq.eng_kind_q);
      ov_entry = u_dut.u_loop.u_seq.eng_entry_q;
      ov_idle = u_dut.u_loop.eng_idle;
      ov_eng_chan = int'(u_dut.u_loop.u_seq.eng_chan_q);
      ov_rows = eng_rows + int'(row_write);
    end
  end
  eng_rows = u_dut.u_loop.eng_idle ? 0 : eng_rows + int'(row_write);
  if (mon_on && eng_trace)
    $display("%s", $sformatf(
             {"ENG %0d ovr %0d err %0d out %0d/%0d q %0d/%0d type %0d ch %0d idle %0d",
              " state %0d kind %0d entry %0d chan %0d step %0d ctl %0d%0d %02h"}, cycle,
             u_dut.buf_ovr, u_dut.loop_err_valid, u_dut.loop_out_valid, u_dut.regs_out_ready,
             u_dut.corr_q_valid, u_dut.loop_q_ready, u_dut.corr_q_type, u_dut.corr_q_chan,
             u_dut.u_loop.eng_idle, u_dut.u_loop.u_seq.eng_state_q, u_dut.u_loop.u_seq.eng_kind_q,
             u_dut.u_loop.u_seq.eng_entry_q, u_dut.u_loop.u_seq.eng_chan_q,
             u_dut.u_loop.u_seq.eng_step_q, u_dut.u_ctl_ram.ram_en, u_dut.u_ctl_ram.ram_we,
             u_dut.u_ctl_ram.ram_addr));
end

class trk_tests_gap extends trk_tests_mut;

  task run(string name);
    case (name)
      "trk_gap_ovr_snap":   test_gap_ovr_snap();
      "trk_gap_tic_lanes":  test_gap_tic_lanes();
      "trk_gap_win_cmd":    test_gap_win_cmd();
      "trk_gap_tic_limits": test_gap_tic_limits();
      "trk_gap_drop":       test_gap_drop();
      "trk_gap_coef_wait":  test_gap_coef_wait();
      "trk_gap_lost_cmd":   test_gap_lost_cmd();
      "trk_gap_ovr_write":  test_gap_ovr_write();
      "trk_gap_stale_cmd":  test_gap_stale_cmd();
      default:              super.run(name);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Common checks
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer ENT_SNAP  = 4;
  localparam [5:0]   IRQ_MODEL = 6'b10_1110;
  // verilog_format: on

  // SEQ, the written vector and every window word against the model's
  // measurement state, complete set or not
  task meas_now(string where);
    logic [31:0] lo, hi, seq, word;
    reg_read(GA_TRK_R_SEQ, seq);
    check_eq({where, " SEQ"}, seq, trk_model_seq(model));
    reg_read(GA_TRK_R_WRITTEN_LO, lo);
    reg_read(GA_TRK_R_WRITTEN_HI, hi);
    check_eq({where, " written vector"}, {hi, lo}, trk_model_written(model));
    for (int c = 0; c < GA_TRK_CHANNELS; c++)
      for (int w = 0; w < WORDS; w++) begin
        reg_read(GA_TRK_R_MEAS + 14'(32 * c + 4 * w), word);
        check_eq($sformatf("%s channel %0d word %0d", where, c, w), word,
                 trk_model_window(model, c, w));
      end
  endtask

  task irq_now(string where);
    logic [31:0] value;
    logic [31:0] enables;
    reg_read(GA_TRK_R_IRQ_STATUS, value);
    check_eq({where, " IRQ_STATUS SET, STATE, CMDERR and OVR"}, value[5:0] & IRQ_MODEL,
             trk_model_irq_status(model) & IRQ_MODEL);
    reg_read(GA_TRK_R_IRQ_ENABLE, enables);
    apb_close();
    @(negedge clk);
    check_eq({where, " irq"}, irq, |(value[5:0] & enables[5:0]));
  endtask

  // ---------------------------------------------------------------------------
  // trk_gap_ovr_snap: an overrun in a TIC block with snapshots pending
  // ---------------------------------------------------------------------------
  // Every channel starts late in block B, so its second epoch falls in the
  // last words of block B + 16. There the INT of a slot is still being
  // updated when the slot's SNAP is offered, and the SNAP waits in the queue.
  // The first 2,047 samples of the next block come at one per cycle, and the
  // last one is held for a random time and then until the queue has been
  // full for SNAP_WAIT cycles, so the overrun falls while an entry, most
  // likely a SNAP, is pending.
  // verilog_format: off
  localparam integer SNAP_WAIT      = 24;
  localparam integer SNAP_WAIT_MAX  = 4000;
  localparam integer OVR_TRIES      = 4;
  // verilog_format: on

  int snap_dropped = 0;
  int sets_partial = 0;

  // Samples at one per cycle up to count, then the bus stops
  task drive_to(longint count);
    apb_close();
    fe_mode = FE_RANDOM;
    fe_duty = 100;
    while (longint'(fe_next) < count) @(negedge clk);
    fe_mode = FE_OFF;
    #(DRIVE_DELAY);
  endtask

  task ovr_attempt(int attempt);
    longint      block_b;
    longint      block_n;
    longint      tic;
    logic [31:0] value;
    logic [31:0] seq_before;
    logic [31:0] lo, hi;
    longint unsigned snaps;
    int          waited = 0;
    int          run = 0;
    int          ovr_before;
    int          prefix;
    int          next_type;
    int          held;
    string       tag = $sformatf("attempt %0d", attempt);

    // 16 prompt reports and 48 state reports fit the FIFO
    reg_write(GA_TRK_R_RPT_EN_LO, 32'h0000_FFFF);
    reg_write(GA_TRK_R_RPT_EN_HI, 32'h0);
    reg_write(GA_TRK_R_IRQ_ENABLE, 32'h22);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);

    // a full set in block B + 8, then the TIC of block B + 16
    block_b = block_ahead();
    block_n = block_b + 16 * GA_TRK_BLOCK_SMP;
    for (int c = 0; c < GA_TRK_CHANNELS; c++)
      cmd_issue(cmd_blind(c, block_b + rng.range(1890, 1967), 0, 0, 1));
    tic = block_b + 8 * GA_TRK_BLOCK_SMP + rng.range(0, GA_TRK_BLOCK_SMP - 1);
    tic_arm(tic, 8 * GA_TRK_BLOCK_SMP);
    run_samples(block_b + 10 * GA_TRK_BLOCK_SMP - longint'(fe_next));
    checkpoint({tag, " 48 running"});
    check(sets_checked >= attempt + 1, $sformatf("%s: the set of block B + 8 was not read", tag));
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);

    // block n is held in the model
    wait_count(block_n + 1000);
    service_reports = 1'b0;
    service_sets = 1'b0;
    reg_read(GA_TRK_R_SEQ, seq_before);
    trk_model_overrun_hold(model);
    words_hold = 1'b1;
    held_chan.delete();
    held_words.delete();
    wait_count(block_n + GA_TRK_BLOCK_SMP);

    // block n + 1 but its last sample
    ovr_before = ovr_count;
    drive_to(block_n + 2 * GA_TRK_BLOCK_SMP - 1);
    wait_cycles(rng.range(0, 1500));
    while (waited < SNAP_WAIT_MAX && run < SNAP_WAIT) begin
      @(negedge clk);
      run = u_dut.corr_q_valid ? run + 1 : 0;
      waited++;
    end
    #(DRIVE_DELAY);
    drive_to(block_n + 2 * GA_TRK_BLOCK_SMP);
    wait_cycles(QUIET_CYCLES);
    check_eq({tag, " overruns"}, ovr_count - ovr_before, 1);

    reg_read(GA_TRK_R_STATUS, value);
    check_eq({tag, " STATUS after the overrun"}, value[2:0], 3'b011);

    // the processed part of block n: INT updates by their NCO words, SNAPs by
    // the written vector of a set that has begun
    reg_read(GA_TRK_R_WRITTEN_LO, lo);
    reg_read(GA_TRK_R_WRITTEN_HI, hi);
    reg_read(GA_TRK_R_SEQ, value);
    snaps = value != seq_before ? {hi, lo} : 64'd0;
    prefix = trk_model_overrun_prefix(model, held_chan.size(), snaps, next_type);
    note($sformatf(
         "%s: overrun after %0d updates and %0d snapshots of block n, queue valid %0d, next type %0d",
         tag, held_chan.size(), $countones(snaps), ovr_q_valid, next_type));
    check(prefix >= 0, $sformatf(
          "%s: %0d updates and snapshots 0x%012h are no prefix of the entries of block n", tag,
          held_chan.size(), snaps));
    if (ovr_q_valid && next_type == ENT_SNAP) snap_dropped++;
    if (snaps != 0) sets_partial++;
    words_hold = 1'b0;
    held = trk_model_overrun_cut(model, prefix < 0 ? held_chan.size() : prefix);
    check(held > prefix, $sformatf("%s: no entry of block n was pending at the overrun", tag));
    words_pull();
    foreach (held_chan[i]) begin
      if (word_q[held_chan[i]].size() == 0)
        tb_error($sformatf("%s: channel %0d NCO words at the overrun the model did not make", tag,
                           held_chan[i]));
      else words_compare(held_chan[i], held_words[i]);
    end

    // what software sees: the cut set, reports, states and causes
    meas_now({tag, " after the overrun"});
    reg_read(GA_TRK_R_SEQ, value);
    if (snaps != 0) check(value[0], $sformatf("%s: SEQ %0d even with the set cut", tag, value));
    rpt_pull();
    check(rpt_expect.size() <= GA_TRK_FIFO_DEPTH, $sformatf(
          "%s: %0d reports expected after the overrun", tag, rpt_expect.size()));
    rpt_drain();
    rpt_pull();
    check_eq({tag, " reports left after the overrun"}, rpt_expect.size(), 0);
    rpt_expect.delete();
    for (int c = 0; c < GA_TRK_CHANNELS; c++)
      check_eq($sformatf("%s CHAN_STATUS %0d", tag, c), trk_model_status(model, c),
               {GA_TRK_RS_OVERRUN, 1'b0, GA_TRK_ST_LOST});
    for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
      reg_read(GA_TRK_R_CHAN_STS + 14'(4 * c), value);
      check_eq($sformatf("%s CHAN_STATUS %0d against the model", tag, c), value,
               trk_model_status(model, c));
    end
    irq_now({tag, " after the overrun"});
    reg_read(GA_TRK_R_IRQ_STATUS, value);
    check(value[GA_TRK_IRQ_OVR], {tag, ": IRQ_STATUS.OVR not set by the overrun"});
    check(!value[GA_TRK_IRQ_SET], {tag, ": IRQ_STATUS.SET set by a set that was cut"});
    words_pull();
    for (int c = 0; c < GA_TRK_CHANNELS; c++)
      check_eq($sformatf("%s channel %0d NCO words left", tag, c), word_q[c].size(), 0);

    // restart, with SEQ and the window kept
    bank_enable(1'b0);
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);
    meas_now({tag, " after the restart"});
    service_reports = 1'b1;
    service_sets = 1'b1;
  endtask

  task test_gap_ovr_snap();
    int attempt = 0;

    cycle_limit = 12_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    meas_all();

    while (attempt < 2 || (snap_dropped == 0 && attempt < OVR_TRIES)) begin
      ovr_attempt(attempt);
      attempt++;
    end

    // a complete set after the cut one
    reg_write(GA_TRK_R_RPT_EN_LO, 32'hFFFF_FFFF);
    reg_write(GA_TRK_R_RPT_EN_HI, 32'h0000_FFFF);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);
    for (int c = 0; c < GA_TRK_CHANNELS; c += 3) cmd_issue(cmd_blind(c, lead_count(), 0, 0, 1));
    tic_arm(lead_count() + 3000, 0);
    run_ms(3.0);
    checkpoint("set after the cut");
    meas_now("set after the cut");

    note($sformatf("%0d overruns, %0d with a partial set, %0d with a SNAP in the queue", attempt,
                   sets_partial, snap_dropped));
    check(sets_partial > 0, "c_trk_set_cut: no overrun left a partial set");
    check(snap_dropped > 0, "c_trk_snap_dropped: no overrun met a SNAP in the queue");
  endtask

  // ---------------------------------------------------------------------------
  // trk_gap_tic_lanes: every epoch and a TIC in lane 14, then lane 15
  // ---------------------------------------------------------------------------
  // With a TIC period of 8 blocks less 15 samples the second TIC is in lane
  // 15 of the word before. Channels 0 to 15 start about 1 ms before the first
  // TIC, so their first two epochs share the TIC word. Channels 0 and 1 have
  // the nominal code word and fraction 0, so their epochs fall exactly on the
  // first and the second TIC sample. Channels 16 to 31 run on signals.
  // verilog_format: off
  localparam integer LANE_PERIOD = 8 * 2048 - 15;
  localparam integer LOAD_LIMIT  = 8192;
  localparam integer LOAD_SLOTS  = 48 * 128;
  // verilog_format: on

  // LOAD cleared while the TIC block fills and read once its processing is
  // over, which ends about 1,900 samples into the next block
  task load_window(longint block_start, string where, output int block_cycles);
    logic [31:0] value;
    wait_count(block_start + 1000);
    reg_write(GA_TRK_R_LOAD, 32'd0);
    wait_count(block_start + 2 * GA_TRK_BLOCK_SMP + 100);
    reg_read(GA_TRK_R_LOAD, value);
    set_poll();
    block_cycles = int'(value[15:0]);
    note($sformatf("%s: LOAD.BLOCK %0d LOAD.UPDATE %0d", where, value[15:0], value[23:16]));
    check(value[15:0] < 16'(LOAD_LIMIT), $sformatf(
          "%s: LOAD.BLOCK %0d not under 8,192", where, value[15:0]));
    check(value[15:0] >= 16'(LOAD_SLOTS), $sformatf(
          "%s: LOAD.BLOCK %0d below 48 slots of 128 words", where, value[15:0]));
    check(value[23:16] <= 8'd128, $sformatf("%s: LOAD.UPDATE %0d above 128", where,
                                            value[23:16]));
  endtask

  task test_gap_tic_lanes();
    longint        block_b;
    longint        tic;
    longint        target    [GA_TRK_CHANNELS];
    real           doppler   [GA_TRK_CHANNELS];
    int            sig_of    [GA_TRK_CHANNELS];
    longint        sample;
    int            word;
    int            load_14;
    int            load_15;
    logic   [31:0] value;

    cycle_limit = 4_000_000;
    bring_up(-1);
    meas_all();
    gen_begin(rng.next());
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);

    block_b = block_ahead();
    word = rng.range(4, 120);
    tic = block_b + 8 * GA_TRK_BLOCK_SMP + 16 * word + 14;
    for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
      doppler[c] = random_doppler(4500.0);
      target[c] = c == 0 ? tic - SMP_PER_MS : c == 1 ? tic - SMP_PER_MS + 1 :
          c < 16 ? tic - SMP_PER_MS - (c - 1) : block_b + rng.range(80, 1967);
      sig_of[c] = -1;
    end
    for (int c = 16; c < 32; c++)
      sig_of[c] = add_signal(c - 15, 45.0, doppler[c], code_phase_for(doppler[c], target[c]));
    note($sformatf("starts in the block at 0x%0h, TIC at 0x%0h (word %0d, lane 14)", block_b, tic,
                   word));

    tic_arm(tic, LANE_PERIOD);
    for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
      if (sig_of[c] >= 0) begin
        start_on_signal(c, sig_of[c], target[c] - 8, random_doppler(30.0), 0.0, 0, 0, 0, 1,
                        sample);
        check(sample >= block_b && sample < block_b + GA_TRK_BLOCK_SMP, $sformatf(
              "channel %0d start 0x%0h outside the block at 0x%0h", c, sample, block_b));
      end else begin
        cmd_t cmd = cmd_blind(c, target[c], 0, 0, 1);
        cmd.carr = carrier_word(IF_HZ + doppler[c]);
        cmd.code = c < 2 ? GA_TRK_CODE_NOM : code_word(doppler[c]);
        cmd.frac = c < 2 ? 32'd0 : rng.next() % cmd.code;
        cmd_issue(cmd);
      end
    end

    load_window(block_b + 8 * GA_TRK_BLOCK_SMP, "TIC in lane 14", load_14);
    check(sets_checked >= 1, "the set with the TIC in lane 14 was not read");
    load_window(block_b + 16 * GA_TRK_BLOCK_SMP, "TIC in lane 15", load_15);
    check(sets_checked >= 2, "the set with the TIC in lane 15 was not read");
    reg_read(GA_TRK_R_STATUS, value);
    check(!value[1], "bank halted at the nominal rate");
    checkpoint("both TIC blocks");

    // every channel in both sets, the TIC-word channels as the model places them
    check_eq("written vector of the lane 15 set", set_model_written, {48{1'b1}});
    note($sformatf("worst LOAD.BLOCK with the TIC in lane 14 %0d, in lane 15 %0d", load_14,
                   load_15));
  endtask

  // ---------------------------------------------------------------------------
  // trk_gap_win_cmd: commands inside register-write windows
  // ---------------------------------------------------------------------------
  // Channels 0 to 15 run on signals with sets 0 and 1. A START is issued
  // within 200 cycles before or after an IF_WORD write, and after a COEF write
  // of the spacing of its own pull-in set, which no running channel uses. Each
  // window runs until the started channel's first update is written, because
  // only that update shows which value the START took. Further commands are
  // issued in the lead and the tail of an IF_WORD window.
  // verilog_format: off
  localparam integer NEAR_CYCLES = 200;
  localparam integer NEAR_GAP    = 120;
  // verilog_format: on

  int near_checked = 0;

  // The marked write and a START of chan, in the given order, with gap idle
  // cycles between the two completions
  task near_start(int chan, int pull, bit write_first, logic [13:0] addr, logic [31:0] data,
                  output longint start);
    cmd_t   c = cmd_blind(chan, lead_count(), 0, pull, 1);
    bit     err;
    longint write_cycle;
    longint cmd_cycle;
    int     gap = rng.range(0, NEAR_GAP);

    cmd_stage(c);
    if (write_first) begin
      timed_write(addr, data);
      write_cycle = cycle;
      wait_cycles(gap);
      trk_model_near(model);
      cmd_write(c.op, c.chan, err);
      cmd_cycle = cycle;
    end else begin
      trk_model_near(model);
      cmd_write(c.op, c.chan, err);
      cmd_cycle = cycle;
      wait_cycles(gap);
      timed_write(addr, data);
      write_cycle = cycle;
    end
    check(!err, $sformatf("START of channel %0d refused", chan));
    note($sformatf("START of channel %0d %0d cycles %s the write of 0x%04h", chan,
                   write_first ? cmd_cycle - write_cycle : write_cycle - cmd_cycle,
                   write_first ? "after" : "before", addr));
    check((write_first ? cmd_cycle - write_cycle : write_cycle - cmd_cycle) < NEAR_CYCLES,
          $sformatf("START of channel %0d not within 200 cycles of the write", chan));
    start = c.sample;
    near_checked++;
  endtask

  task near_tail(longint start);
    run_samples(start + SMP_PER_MS + 3 * GA_TRK_BLOCK_SMP - longint'(fe_next));
  endtask

  task test_gap_win_cmd();
    int     sig[16];
    longint sample;
    longint start;
    coef_t  k;
    cmd_t   c;

    cycle_limit = 8_000_000;
    bring_up(-1);
    meas_all();
    gen_begin(rng.next());
    for (int i = 0; i < 16; i++)
      sig[i] = add_signal(i + 1, rng.uniform(45.0, 49.0), random_doppler(4500.0),
                          rng.uniform(0.0, 1023.0));
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(500);
    for (int i = 0; i < 16; i++)
      start_on_signal(i, sig[i], lead_count(), random_doppler(50.0), rng.uniform(-0.15, 0.15), 0,
                      0, 0, 1, sample);
    tic_arm(lead_count() + 2000, 3 * SMP_PER_MS + 9);
    run_ms(5.0);

    // IF_WORD, then a START
    window_begin("before IF_WORD and START");
    window_lead();
    near_start(40, 0, 1'b1, GA_TRK_R_IF_WORD, carrier_word(IF_HZ + 2000.0), start);
    near_tail(start);
    window_end("IF_WORD then START");

    // a START, then IF_WORD back
    window_begin("before START and IF_WORD");
    window_lead();
    near_start(41, 0, 1'b0, GA_TRK_R_IF_WORD, carrier_word(IF_HZ), start);
    near_tail(start);
    window_end("START then IF_WORD");

    // the spacing of set 2, next to a START that pulls in with it
    k = coef_example(2);
    k.spacing = 10;
    window_begin("before COEF and START");
    window_lead();
    near_start(42, 2, 1'b1, GA_TRK_R_COEF + 14'(64 + 12), coef_word(k, 3), start);
    near_tail(start);
    window_end("COEF spacing then START");
    k.spacing = 14;
    window_begin("before START and COEF");
    window_lead();
    near_start(43, 2, 1'b0, GA_TRK_R_COEF + 14'(64 + 12), coef_word(k, 3), start);
    near_tail(start);
    window_end("START then COEF spacing");

    // CONFIG and STOP acting about where the write falls, a START and a
    // CONFIG well after it
    window_begin("before IF_WORD with commands");
    c = cmd_plain(GA_TRK_OP_CONFIG, 3, lead_count() + rng.range(0, 2047));
    c.len = 1;
    cmd_issue(c);
    cmd_issue(cmd_plain(GA_TRK_OP_STOP, 5, lead_count() + rng.range(0, 2047)));
    window_lead();
    timed_write(GA_TRK_R_IF_WORD, carrier_word(IF_HZ - 1500.0));
    wait_cycles(NEAR_CYCLES + rng.range(50, 500));
    c = cmd_blind(44, lead_count(), 0, 0, 1);
    cmd_issue(c);
    start = c.sample;
    c = cmd_plain(GA_TRK_OP_CONFIG, 7, lead_count() + rng.range(0, 2047));
    c.pull = 2;
    c.track = 3;
    cmd_issue(c);
    near_tail(start);
    window_end("IF_WORD with commands");

    run_ms(3.0);
    checkpoint("after the windows");
    check_eq("windows checked", windows_checked, 5);
    check_eq("STARTs next to a write", near_checked, 4);
  endtask

  // ---------------------------------------------------------------------------
  // trk_gap_tic_limits: TIC_PERIOD 2,048 and TICs armed in the past
  // ---------------------------------------------------------------------------
  // A TIC is re-armed only with the bus stopped, so the DUT has processed
  // every complete block and no block can check either TIC.
  task tic_rearm(longint count, int unsigned period);
    quiesce();
    tic_arm(count, period);
    resume();
  endtask

  task seq_same(string where, logic [31:0] seq_old);
    logic [31:0] seq;
    reg_read(GA_TRK_R_SEQ, seq);
    check_eq({where, " SEQ"}, seq, seq_old);
    check_eq({where, " model SEQ"}, trk_model_seq(model), seq_old);
  endtask

  task test_gap_tic_limits();
    longint        block_b;
    logic   [31:0] value;
    logic   [31:0] seq;
    int            sets_before;

    cycle_limit = 6_000_000;
    bring_up(-1);
    meas_all();
    gen_begin(rng.next());

    // TIC_HI written with the bank disabled does not arm
    tic_arm(longint'(fe_next) + 3000, 0);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);
    block_b = block_ahead();
    start_in_block(0, GA_TRK_CHANNELS - 1, block_b);
    run_samples(block_b + GA_TRK_BLOCK_SMP - longint'(fe_next));
    checkpoint("48 started");
    seq_same("TIC written while disabled", 32'd0);

    // A set in every block, 48 snapshots each. Eight channels are read, so
    // that a read fits between two sets.
    sets_before = sets_checked;
    meas_chans.delete();
    for (int i = 0; i < 8; i++) meas_chans.push_back(6 * i + rng.range(0, 5));
    tic_rearm(lead_count(), GA_TRK_BLOCK_SMP);
    reg_write(GA_TRK_R_LOAD, 32'd0);
    run_samples(12 * GA_TRK_BLOCK_SMP);
    reg_read(GA_TRK_R_LOAD, value);
    note($sformatf("TIC every block: LOAD.BLOCK %0d LOAD.UPDATE %0d, %0d sets read, %0d torn",
                   value[15:0], value[23:16], sets_checked - sets_before, sets_torn));
    check(value[15:0] < 16'(LOAD_LIMIT), $sformatf(
          "TIC every block: LOAD.BLOCK %0d not under 8,192", value[15:0]));
    reg_read(GA_TRK_R_STATUS, value);
    check(!value[1], "bank halted with a TIC in every block");
    checkpoint("TIC every block");
    meas_all();
    check(sets_checked - sets_before >= 3, $sformatf(
          "only %0d sets read with a TIC in every block", sets_checked - sets_before));
    check(trk_model_seq(model) >= 2 * 8, $sformatf("model SEQ %0d after 12 TIC blocks",
                                                   trk_model_seq(model)));

    // one shot in a processed block: skipped, no set
    tic_rearm(longint'(fe_next) - 3 * GA_TRK_BLOCK_SMP - rng.range(0, 2047), 0);
    reg_read(GA_TRK_R_SEQ, seq);
    run_samples(6 * GA_TRK_BLOCK_SMP);
    checkpoint("one-shot TIC in the past");
    seq_same("one-shot TIC in the past", seq);

    // period 2,048 from a processed block: one step per block, so it never
    // reaches a block
    tic_rearm(longint'(fe_next) - 3 * GA_TRK_BLOCK_SMP - rng.range(0, 2047), GA_TRK_BLOCK_SMP);
    reg_read(GA_TRK_R_SEQ, seq);
    run_samples(8 * GA_TRK_BLOCK_SMP);
    checkpoint("periodic TIC of 2,048 in the past");
    seq_same("periodic TIC of 2,048 in the past", seq);

    // a longer period catches up one step per block, then makes sets
    sets_before = sets_checked;
    tic_rearm(longint'(fe_next) - 5 * GA_TRK_BLOCK_SMP - rng.range(0, 2047),
              3 * GA_TRK_BLOCK_SMP + 100);
    reg_read(GA_TRK_R_SEQ, seq);
    run_samples(4 * GA_TRK_BLOCK_SMP);
    checkpoint("periodic TIC catching up");
    reg_read(GA_TRK_R_SEQ, value);
    note($sformatf("catching up: SEQ %0d to %0d", seq, value));
    run_samples(16 * GA_TRK_BLOCK_SMP);
    checkpoint("periodic TIC caught up");
    check(sets_checked - sets_before >= 2, $sformatf(
          "only %0d sets read after the TIC caught up", sets_checked - sets_before));

    // a set with no snapshot
    for (int c = 0; c < GA_TRK_CHANNELS; c++)
      cmd_issue(cmd_plain(GA_TRK_OP_STOP, c, lead_count() + rng.range(0, 2047)));
    run_samples(CMD_LEAD + CMD_MARGIN + 4 * GA_TRK_BLOCK_SMP);
    tic_rearm(lead_count(), 0);
    checkpoint("all stopped");
    reg_read(GA_TRK_R_SEQ, seq);
    run_samples(CMD_LEAD + CMD_MARGIN + 3 * GA_TRK_BLOCK_SMP);
    checkpoint("empty set");
    reg_read(GA_TRK_R_SEQ, value);
    check_eq("SEQ after a set with no snapshot", value, seq + 2);
    check_eq("written vector of a set with no snapshot", set_model_written, 0);
  endtask

  // ---------------------------------------------------------------------------
  // trk_gap_drop: commands dropped by LOST and by a bank clear
  // ---------------------------------------------------------------------------
  // Set 3 fails the power test on every integration, so its channels go
  // LOST after LOST_N integrations with a CONFIG and a STOP still
  // outstanding. Then 40 channels end their integrations in one block, and
  // CTRL.ENABLE is cleared while a CONFIG waits for the update in progress.
  // The model holds that block's entries and processes those the DUT
  // finished before the clear.
  // verilog_format: off
  localparam integer DROP_LOST_N = 12;
  localparam integer DROP_TRIES  = 3;
  // verilog_format: on

  task wait_update_start(output bit seen);
    int waited = 0;
    apb_close();
    seen = 1'b0;
    while (!seen && waited < 4 * GA_TRK_BLOCK_SMP) begin
      @(negedge clk);
      seen = u_dut.loop_busy && !busy_last;
      waited++;
    end
    #(DRIVE_DELAY);
  endtask

  task drop_on_clear(int attempt);
    longint      block_b;
    longint      tic;
    logic [31:0] value;
    logic [31:0] cmd_err;
    cmd_t        c;
    bit          err;
    bit          seen;
    int          done;
    int          held;
    int          clears;
    string       tag = $sformatf("clear %0d", attempt);

    reg_write(GA_TRK_R_RPT_EN_LO, 32'h0000_FFFF);
    reg_write(GA_TRK_R_RPT_EN_HI, 32'h0);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);
    block_b = block_ahead();
    start_in_block(0, 39, block_b);
    tic = block_b + 12 * GA_TRK_BLOCK_SMP + rng.range(0, 2047);
    tic_arm(tic, 0);
    run_samples(block_b + 2 * GA_TRK_BLOCK_SMP - longint'(fe_next));
    checkpoint({tag, " 40 running"});

    // block B + 8 holds every first integration
    c = cmd_plain(GA_TRK_OP_CONFIG, rng.range(0, 39), block_b + 13 * GA_TRK_BLOCK_SMP);
    c.len = 1;
    cmd_stage(c);
    wait_count(block_b + 8 * GA_TRK_BLOCK_SMP + 1000);
    service_reports = 1'b0;
    service_sets = 1'b0;
    trk_model_overrun_hold(model);
    words_hold = 1'b1;
    held_chan.delete();
    held_words.delete();
    wait_count(block_b + 9 * GA_TRK_BLOCK_SMP + 2);
    repeat (rng.range(0, 6)) wait_update_start(seen);
    wait_update_start(seen);
    check(seen, {tag, ": no update started in the block"});

    // CMD, then CTRL at once, while the update runs
    clears = clear_count;
    apb_idle_max = 0;
    cmd_write(c.op, c.chan, err);
    check(!err, {tag, ": CONFIG refused at the write"});
    check(c.sample >= cmd_write_lc + CMD_LEAD, {tag, ": CONFIG not in time"});
    done = held_chan.size();
    held = trk_model_hold_cut(model, done);
    bank_enable(1'b0);
    apb_idle_max = 3;
    wait_cycles(300);
    note($sformatf("%s: cleared after %0d of %0d updates, command pending %0d, update running %0d",
                   tag, done, held, clear_cmd_valid, clear_busy));
    check_eq({tag, " bank clears"}, clear_count - clears, 1);
    check_eq({tag, " updates finished after the cut"}, held_chan.size(), done);
    check(held > done, {tag, ": no entry was held at the clear"});
    words_hold = 1'b0;
    words_pull();
    foreach (held_chan[i]) begin
      if (word_q[held_chan[i]].size() == 0)
        tb_error($sformatf("%s: channel %0d NCO words the model did not make", tag,
                           held_chan[i]));
      else words_compare(held_chan[i], held_words[i]);
    end
    if (clear_cmd_valid && clear_busy) drop_cleared++;

    // cleared: no report of the clear, every channel IDLE, the CONFIG gone
    rpt_drain();
    rpt_pull();
    check_eq({tag, " reports left after the clear"}, rpt_expect.size(), 0);
    rpt_expect.delete();
    reg_read(GA_TRK_R_STATUS, value);
    check_eq({tag, " STATUS after the clear"}, value[2:0], 3'b000);
    for (int ch = 0; ch < GA_TRK_CHANNELS; ch++)
      chan_expect({tag, " after the clear"}, ch, 32'd0);
    reg_read(GA_TRK_R_CMD_ERR, cmd_err);
    check_eq({tag, " CMD_ERR after the clear"}, cmd_err, trk_model_cmd_err(model));
    irq_now({tag, " after the clear"});

    // enabled again: no stale command, no set at the disarmed TIC
    service_reports = 1'b1;
    service_sets = 1'b1;
    bank_enable(1'b1);
    wait_cycles(300);
    reg_read(GA_TRK_R_STATUS, value);
    check_eq({tag, " STATUS after the enable"}, value[2:0], 3'b001);
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq({tag, " CMD_ERR after the enable"}, value, cmd_err);
    for (int ch = 0; ch < GA_TRK_CHANNELS; ch += 4)
      cmd_issue(cmd_blind(ch, lead_count(), 0, 0, 1));
    if (tic > longint'(fe_next)) run_samples(tic - longint'(fe_next) + 3 * GA_TRK_BLOCK_SMP);
    checkpoint({tag, " after the enable"});
    quiesce();
    bank_enable(1'b0);
    resume();
  endtask

  int drop_cleared = 0;

  task test_gap_drop();
    int     chan_cfg = 20;
    int     chan_stop = 21;
    longint s0;
    longint s1;
    cmd_t   c;
    coef_t  k;
    int     attempt = 0;

    cycle_limit = 8_000_000;
    bring_up(-1);
    meas_all();
    gen_begin(rng.next());
    k = coef_example(1);
    k.lost_n = DROP_LOST_N;
    k.pwr_thr = 65535;
    coef_write(3, k);
    reg_write(GA_TRK_R_IRQ_ENABLE, 32'h3F);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);

    // LOST (WEAK) with a CONFIG and a STOP outstanding
    c = cmd_blind(chan_cfg, lead_count(), 0, 3, 3);
    cmd_issue(c);
    s0 = c.sample;
    c = cmd_blind(chan_stop, lead_count(), 0, 3, 3);
    cmd_issue(c);
    s1 = c.sample;
    run_samples(s1 + 2 * GA_TRK_BLOCK_SMP - longint'(fe_next));
    c = cmd_plain(GA_TRK_OP_CONFIG, chan_cfg, s0 + (DROP_LOST_N + 8) * SMP_PER_MS);
    c.len = 1;
    cmd_issue(c);
    cmd_issue(cmd_plain(GA_TRK_OP_STOP, chan_stop, s1 + (DROP_LOST_N + 8) * SMP_PER_MS));
    run_samples(300);
    chan_expect("CONFIG outstanding", chan_cfg, status_word(GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE,
                                                             1'b1));
    chan_expect("STOP outstanding", chan_stop, status_word(GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE, 1'b1));
    reg_write(GA_TRK_R_CMD_ERR, 32'h0F);
    run_samples(s1 + (DROP_LOST_N + 12) * SMP_PER_MS - longint'(fe_next));
    checkpoint("LOST with commands outstanding");
    chan_expect("LOST with a CONFIG outstanding", chan_cfg,
                status_word(GA_TRK_ST_LOST, GA_TRK_RS_WEAK, 1'b0));
    chan_expect("LOST with a STOP outstanding", chan_stop,
                status_word(GA_TRK_ST_LOST, GA_TRK_RS_WEAK, 1'b0));
    cmd_err_expect("LOST with commands outstanding", 0, 4'b0000);

    // CTRL.ENABLE cleared while a CONFIG waits for the loop engine
    quiesce();
    bank_enable(1'b0);
    resume();
    while (attempt < DROP_TRIES) begin
      drop_on_clear(attempt);
      attempt++;
    end
    note($sformatf("%0d clears, %0d with the CONFIG waiting behind an update", attempt,
                   drop_cleared));
    check(drop_cleared > 0, "c_trk_cmd_dropped_by_clear: no clear met a waiting command");
  endtask

  // ---------------------------------------------------------------------------
  // trk_gap_coef_wait: COEF accesses while every update of a block runs
  // ---------------------------------------------------------------------------
  // 48 channels end their integrations in one block that also holds a TIC.
  // While the loop engine works through it, set 3, which no channel uses, is
  // written once or twice and read back with no idle cycle, so the second
  // write and the read wait for the write before them to be applied between
  // two updates.
  localparam integer COEF_WAIT_LIMIT = 210;

  task test_gap_coef_wait();
    longint        block_b;
    longint        stop_at;
    logic   [31:0] shadow_coef[8];
    logic   [31:0] data;
    logic   [31:0] seen;
    coef_t         k = coef_example(3);
    int            word;
    int            pairs = 0;

    cycle_limit = 3_000_000;
    bring_up(-1);
    meas_all();
    gen_begin(rng.next());
    for (int w = 0; w < WORDS; w++) shadow_coef[w] = coef_word(k, w);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);
    block_b = block_ahead();
    start_in_block(0, GA_TRK_CHANNELS - 1, block_b);
    tic_arm(block_b + 8 * GA_TRK_BLOCK_SMP + rng.range(0, 2047), 0);
    run_samples(block_b + 2 * GA_TRK_BLOCK_SMP - longint'(fe_next));
    checkpoint("48 started");
    coef_wait_max = '{0, 0};

    // write and read back through the block with every first integration
    wait_count(block_b + 9 * GA_TRK_BLOCK_SMP + 2);
    apb_idle_max = 0;
    stop_at = cycle + 4 * GA_TRK_BLOCK_SMP;
    while (cycle < stop_at) begin
      repeat (rng.range(1, 2)) begin
        word = rng.range(0, 6);
        data = rng.next();
        if (word == 3) data[20:16] = 5'(rng.range(2, 16));
        reg_write(GA_TRK_R_COEF + 14'(96 + 4 * word), data);
        shadow_coef[word] = data & (word == 3 ? 32'h711F_FFFF : word == 4 ? 32'h3FFF_FFFF :
                                    word == 5 ? 32'hFFFF_FF1F : word == 6 ? 32'h0000_FFFF :
                                    32'hFFFF_FFFF);
      end
      word = rng.range(0, 6);
      reg_read(GA_TRK_R_COEF + 14'(96 + 4 * word), seen);
      check_eq($sformatf("COEF set 3 word %0d read back", word), seen, shadow_coef[word]);
      pairs++;
    end
    apb_idle_max = 3;
    note($sformatf("%0d COEF rounds, most wait states: write %0d, read %0d", pairs,
                   coef_wait_max[1], coef_wait_max[0]));
    check(coef_wait_max[0] <= COEF_WAIT_LIMIT && coef_wait_max[1] <= COEF_WAIT_LIMIT,
          "a COEF access above 210 wait states");
    check(coef_wait_max[0] > 2, "no COEF read waited for a write");
    check(coef_wait_max[1] > 0, "no COEF write waited for the one before it");
    run_ms(2.0);
    checkpoint("after the COEF accesses");
  endtask

  // ---------------------------------------------------------------------------
  // trk_gap_lost_cmd: a STOP_DONE behind the INT that makes its channel LOST,
  // and a late command whose next slot is held by that INT
  // ---------------------------------------------------------------------------
  // Set 3 is the 1 ms tracking example set with LOST_N 3 and PWR_THR 65,535,
  // so the power test fails on every integration and the third one makes the
  // channel LOST (WEAK). A command entry of that channel behind the INT is
  // dropped without a report or an error (design 4.7, interface 5.4).
  //
  // STOP: a channel on a 45 dB-Hz signal. A TIC between its second and third
  // epochs gives the code phase and word, from which the sample of the third
  // epoch follows (design 3.4), and a STOP issued in time acts a few samples
  // after it in the same block. The slot queues the INT, then the STOP_DONE.
  // A STOP on the epoch sample itself masks the epoch's lane, so no INT is
  // made and the channel stops: that round and the one a sample after the
  // epoch pin the computed sample down.
  //
  // LATE: a channel on noise whose third epoch falls in the last word of
  // block b, with LATE_FILL channels ahead of it stopped at the end of block
  // b, so that block b is long and block b + 1 has nothing to do before its
  // slot. The model holds block b's entries. A STOP or CONFIG with its
  // sample before a - 4,096 (too late, interface 5.5) is written just after
  // the correlator has read the channel's rows for block b, so the loop
  // engine takes it before the INT, with the channel running, and the model
  // is given it before the held INT in the same way. The last sample of
  // block b + 1 is held until the INT, block b's last entry, is taken at
  // step 2 of its update, so block b + 1 reaches the channel's slot while
  // the update still runs. The interlock holds the slot's row 0 request
  // until the update has made the channel LOST, and the slot then reads
  // nothing (design 3.1), so no LATE is queued although the command is too
  // late for block b + 1. Every round must show that held request.
  // verilog_format: off
  localparam integer LOST_N_TEST = 3;
  localparam integer LATE_FILL   = 20;
  localparam integer STOP_ROUNDS = 3;  // rounds with the STOP after the epoch
  localparam integer LATE_ROUNDS = 4;
  localparam integer POLL_LIMIT  = 20000;
  // verilog_format: on

  int stop_reached = 0;
  int held_reached = 0;

  // Sample at which the correlator finds the first epoch after a snapshot at
  // tic, from the lane positions of every word on with the snapshot's code
  // word (design 3.4)
  function longint epoch_after(longint tic, int unsigned chip, int unsigned frac,
                               int unsigned word);
    longint unsigned x;
    longint unsigned xm;
    int              lane = int'((tic - block0) % 16);
    int unsigned     f;
    int unsigned     w = word >> 16;
    x = ({32'd0, chip} << 32) + {32'd0, frac} - 64'(lane) * 64'(word);
    for (int m = 0; m < 8 * GA_TRK_BLOCK_WORDS; m++) begin
      xm = x + 64'(16 * m) * 64'(word);
      f  = {16'd0, xm[31:16]};
      for (int k = 0; k < GA_TRK_LANES; k++)
        if (xm[63:32] + ((f + 32'(k) * w) >> 16) >= GA_TRK_CODE_LEN)
          return tic - lane + 16 * m + k;
    end
    return -1;
  endfunction

  // Queue entries of chan taken since q_takes was cleared
  function void chan_takes(int chan, ref q_take_t got[$]);
    got.delete();
    foreach (q_takes[i]) if (q_takes[i].chan == chan) got.push_back(q_takes[i]);
  endfunction

  function string takes_text(q_take_t got[$]);
    string text = "";
    foreach (got[i])
      text = {text, $sformatf(" %s@%0d(block %0d)",
                              got[i].kind == GA_TRK_Q_INT ? "INT" :
                              got[i].kind == GA_TRK_Q_START_DONE ? "START_DONE" :
                              got[i].kind == GA_TRK_Q_STOP_DONE ? "STOP_DONE" :
                              got[i].kind == GA_TRK_Q_LATE ? "LATE" : "OTHER",
                              got[i].at, got[i].block)};
    return text;
  endfunction

  // First cycle of block, after cycle after, in which row 0 of chan was
  // asked for and refused with the channel live, or -1
  function longint row0_held_at(int chan, int block, longint after);
    foreach (row0_asks[i])
      if (row0_asks[i].chan == chan && row0_asks[i].block == block && row0_asks[i].at > after &&
          row0_asks[i].live && !row0_asks[i].gnt)
        return row0_asks[i].at;
    return -1;
  endfunction

  // Grant of row 0 of chan in block, or -1
  function longint row0_gnt_at(int chan, int block);
    foreach (row0_asks[i])
      if (row0_asks[i].chan == chan && row0_asks[i].block == block && row0_asks[i].gnt)
        return row0_asks[i].at;
    return -1;
  endfunction

  // First cycle without the row 0 request of chan in block, or -1 if it
  // was granted or never made
  function longint row0_gave_up_at(int chan, int block);
    longint last = -1;
    if (row0_gnt_at(chan, block) >= 0) return -1;
    foreach (row0_asks[i])
      if (row0_asks[i].chan == chan && row0_asks[i].block == block) last = row0_asks[i].at;
    return last < 0 ? -1 : last + 1;
  endfunction

  function bit has_late(q_take_t got[$]);
    foreach (got[i]) if (got[i].kind == GA_TRK_Q_LATE) return 1'b1;
    return 1'b0;
  endfunction

  // The model's reports of chan made so far: the prompt report of the third
  // integration with the change to LOST (WEAK), and nothing after it
  task model_lost_report(string where, int chan);
    longint unsigned r [$];
    rpt_pull();
    foreach (rpt_expect[i]) if (rpt_expect[i][63:58] == 6'(chan)) r.push_back(rpt_expect[i]);
    check(r.size() >= 1, {where, ": the model made no report of the channel"});
    if (r.size() == 0) return;
    check(r[$][GA_TRK_RPT_PROMPT] && r[$][51] && r[$][55:53] == GA_TRK_ST_LOST &&
          r[$][57:56] == GA_TRK_RS_WEAK && r[$][50:32] == 19'(LOST_N_TEST),
          {where, ": the model's last report is not the third prompt report, LOST (WEAK): ",
           rpt_text(r[$])});
  endtask

  task poll_until_read(int chan, longint after, string where);
    int waited = 0;
    apb_close();
    while (ctl_read_at[chan] <= after && waited < POLL_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    #(DRIVE_DELAY);
    if (ctl_read_at[chan] <= after) fail_now({where, ": the rows were never read"});
  endtask

  task poll_until_idle(string where);
    int waited = 0;
    apb_close();
    @(negedge clk);
    while (u_dut.corr_busy && waited < POLL_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    #(DRIVE_DELAY);
    if (u_dut.corr_busy) fail_now({where, ": the correlator stayed busy"});
  endtask

  task lost_stop_case(int round, int chan, int d);
    string           tag = $sformatf("STOP %0d (channel %0d, epoch + %0d)", round, chan, d);
    bit              on_epoch = d == 0;
    real             dopp = random_doppler(3000.0);
    int              off = rng.range(48, 1990);
    longint          b3;
    longint          target;
    longint          s0;
    longint          tic;
    longint          t3;
    longint          s;
    int              sig;
    int              held;
    int              states;
    int              ho_n;
    int unsigned     w          [4];
    q_take_t         got        [$];
    logic     [31:0] value;

    // the third epoch at offset off of block b3
    b3 = block_ahead() + 24 * GA_TRK_BLOCK_SMP;
    target = b3 + off - LOST_N_TEST * SMP_PER_MS;
    sig = add_signal(rng.range(1, 32), 45.0, dopp, code_phase_for(dopp, target));
    start_on_signal(chan, sig, target - 8, random_doppler(30.0), rng.uniform(-0.1, 0.1), 0, 0, 3,
                    3, s0);
    tic = s0 + 2 * SMP_PER_MS + 2 * GA_TRK_BLOCK_SMP + rng.range(0, GA_TRK_BLOCK_SMP - 1);
    tic_arm(tic, 0);
    meas_chans.delete();
    meas_chans.push_back(chan);

    // the code phase at the TIC, as soon as the model has made the snapshot
    wait_count(block_start_of(tic) + GA_TRK_BLOCK_SMP + 1);
    wait_cycles(4);
    check(trk_model_written(model) == 64'd1 << chan, {tag, ": no snapshot at the TIC"});
    for (int i = 0; i < 4; i++) w[i] = trk_model_window(model, chan, i);
    check_eq({tag, " EPOCH at the TIC"}, w[0], LOST_N_TEST - 1);
    t3 = epoch_after(tic, w[1] & 32'h3FF, w[2], w[3]);
    s = t3 + d;
    b3 = block_start_of(t3);
    note($sformatf("%s: start 0x%0h, TIC 0x%0h, third epoch 0x%0h (block offset %0d), STOP 0x%0h",
                   tag, s0, tic, t3, t3 - b3, s));
    check(t3 > tic && block_start_of(s) == b3, {tag, ": STOP not in the block of the third epoch"});

    // STOP in time, with the channel in PULL_IN and nothing outstanding
    chan_expect({tag, " before the STOP"}, chan, status_word(GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE,
                                                             1'b0));
    cmd_issue(cmd_plain(GA_TRK_OP_STOP, chan, s));
    chan_expect({tag, " STOP outstanding"}, chan, status_word(GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE,
                                                              1'b1));
    reg_write(GA_TRK_R_CMD_ERR, 32'h0F);

    // block b3 held in the model, then processed
    wait_count(b3 + 2);
    wait_cycles(4);
    service_reports = 1'b0;
    service_sets = 1'b0;
    q_takes.delete();
    row0_asks.delete();
    q_log = 1'b1;
    states = rpt_state_count[chan];
    trk_model_overrun_hold(model);
    wait_count(b3 + GA_TRK_BLOCK_SMP + 1);
    wait_cycles(4);
    ho_n = handovers;
    held = trk_model_hold_cut(model, 64);
    if (on_epoch) begin
      check_eq({tag, " entries of the STOP's block in the model (STOP_DONE)"}, held, 1);
      check_eq({tag, " model CHAN_STATUS after the STOP's block"}, trk_model_status(model, chan),
               32'd0);
    end else begin
      check_eq({tag, " entries of the STOP's block in the model (INT, STOP_DONE)"}, held, 2);
      check_eq({tag, " model CHAN_STATUS after the STOP's block"}, trk_model_status(model, chan),
               status_word(GA_TRK_ST_LOST, GA_TRK_RS_WEAK, 1'b0));
      model_lost_report(tag, chan);
    end
    service_reports = 1'b1;
    service_sets = 1'b1;

    // the bank's queue: the INT, then the STOP_DONE, in one block
    run_samples(3 * GA_TRK_BLOCK_SMP);
    q_log = 1'b0;
    chan_takes(chan, got);
    note({tag, ": queue entries of the channel", takes_text(got)});
    if (on_epoch) begin
      check(got.size() == 1 && got[0].kind == GA_TRK_Q_STOP_DONE && got[0].block == ho_n,
            {tag, ": the bank did not queue the STOP_DONE alone in the STOP's block"});
      checkpoint(tag);
      chan_expect({tag, " STOP on the epoch"}, chan, 32'd0);
      check_eq({tag, " state reports"}, rpt_state_count[chan], states + 1);
      check_eq({tag, " state report STATE"}, rpt_last_state[chan][55:53], GA_TRK_ST_IDLE);
      trk_sig_off(gen, sig);
      return;
    end
    if (got.size() == 2 && got[0].kind == GA_TRK_Q_INT && got[1].kind == GA_TRK_Q_STOP_DONE &&
        got[0].block == ho_n && got[1].block == ho_n)
      stop_reached++;
    else
      tb_error({tag, ": the bank did not queue the INT and then the STOP_DONE in the STOP's block"});

    // LOST (WEAK) with the STOP dropped: no state report, no error
    checkpoint(tag);
    chan_expect({tag, " STOP behind the INT"}, chan, status_word(GA_TRK_ST_LOST, GA_TRK_RS_WEAK,
                                                                 1'b0));
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq({tag, " CMD_ERR against the model"}, value, trk_model_cmd_err(model));
    check_eq({tag, " CMD_ERR error bits"}, value[3:0], 0);
    check_eq({tag, " state reports"}, rpt_state_count[chan], states);

    // back to IDLE for the next round
    cmd_issue(cmd_plain(GA_TRK_OP_STOP, chan, lead_count()));
    checkpoint({tag, " back to IDLE"});
    chan_expect({tag, " STOP of the LOST channel"}, chan, 32'd0);
    trk_sig_off(gen, sig);
  endtask

  task lost_late_case(int round, int chan, int op);
    string           tag = $sformatf("LATE %0d (channel %0d)", round, chan);
    longint          b;
    longint          ho_at;
    longint          read_at;
    longint          take_at;
    int              ho_n;
    int              held;
    int              states;
    int              waited;
    int              at_int;
    longint          t_int;
    longint          held_at;
    bit              err;
    cmd_t            c;
    cmd_t            late;
    q_take_t         got        [$];
    logic     [31:0] value;

    // the third epoch in the last word of block b, the fillers started in
    // block b - 6 so that none of their epochs falls in block b
    b = block_ahead() + 24 * GA_TRK_BLOCK_SMP;
    c = cmd_plain(GA_TRK_OP_START, chan, b + rng.range(2020, 2036) - LOST_N_TEST * SMP_PER_MS);
    c.carr = carrier_word(IF_HZ);
    c.g2 = g2_for_prn(rng.range(1, 32));
    c.pull = 3;
    c.track = 3;
    cmd_issue(c);
    for (int f = 0; f < LATE_FILL; f++)
      cmd_issue(cmd_blind(f, b - 6 * GA_TRK_BLOCK_SMP + rng.range(16, 2031), 0, 0, 1));
    wait_count(b - 4 * GA_TRK_BLOCK_SMP + 64);
    for (int f = 0; f < LATE_FILL; f++)
      cmd_issue(cmd_plain(GA_TRK_OP_STOP, f, b + rng.range(2032, 2047)));
    chan_expect({tag, " before the late command"}, chan, status_word(
                GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE, 1'b0));
    reg_write(GA_TRK_R_CMD_ERR, 32'h0F);

    // the late command staged
    late = cmd_plain(op, chan, b - rng.range(16, 3 * GA_TRK_BLOCK_SMP));
    late.len = 1;
    late.pull = 3;
    late.track = 3;
    cmd_stage(late);

    // block b held in the model; block b + 1 but its last sample at once
    wait_count(b + 2);
    wait_cycles(4);
    service_reports = 1'b0;
    service_sets = 1'b0;
    q_takes.delete();
    row0_asks.delete();
    q_log = 1'b1;
    states = rpt_state_count[chan];
    trk_model_overrun_hold(model);
    wait_count(b + GA_TRK_BLOCK_SMP);
    drive_to(b + 2 * GA_TRK_BLOCK_SMP - 1);
    ho_at = handover_at;
    ho_n = handovers;

    // the command just after the rows are read for block b
    poll_until_read(chan, ho_at, tag);
    read_at = ctl_read_at[chan];
    apb_idle_max = 0;
    cmd_write(late.op, chan, err);
    apb_idle_max = 3;
    check(!err, {tag, ": late command refused at the write"});
    check(late.sample < cmd_write_lc - CMD_LEAD, $sformatf(
          "%s: command at 0x%0h not too late (last sample 0x%0h)", tag, late.sample, cmd_write_lc));
    waited = 0;
    apb_close();
    while (!(cmd_take_at > read_at && cmd_take_chan == chan) && waited < POLL_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    #(DRIVE_DELAY);
    take_at = cmd_take_at;
    chan_takes(chan, got);
    at_int = -1;
    foreach (got[i]) if (got[i].kind == GA_TRK_Q_INT && at_int < 0) at_int = i;
    note($sformatf("%s: block b handed over at cycle %0d, rows read at %0d, command taken at %0d",
                   tag, ho_at, read_at, take_at));
    check(take_at > read_at && (at_int < 0 || got[at_int].at > take_at),
          {tag, ": the command was not taken between the row read and the INT"});

    // the model takes the INT after the command
    held = trk_model_hold_cut(model, 64);
    check_eq({tag, " entries of block b in the model"}, held, LATE_FILL + 1);
    check_eq({tag, " model CHAN_STATUS after block b"}, trk_model_status(model, chan),
             status_word(GA_TRK_ST_LOST, GA_TRK_RS_WEAK, 1'b0));
    model_lost_report(tag, chan);

    // block b + 1 handed over as soon as block b's last entry is taken
    poll_until_idle(tag);
    drive_to(b + 2 * GA_TRK_BLOCK_SMP);
    fe_mode = FE_NOMINAL;
    service_reports = 1'b1;
    service_sets = 1'b1;
    run_samples(3 * GA_TRK_BLOCK_SMP);
    q_log = 1'b0;

    // the slot of block b + 1 held by the INT, then nothing queued
    chan_takes(chan, got);
    t_int = take_of(chan, GA_TRK_Q_INT, ho_n);
    held_at = row0_held_at(chan, ho_n + 1, t_int);
    note($sformatf("%s: INT at %0d, row 0 asked at %0d, granted at %0d, given up at %0d", tag,
                   t_int, held_at, row0_gnt_at(chan, ho_n + 1), row0_gave_up_at(chan, ho_n + 1)));
    note({tag, ": queue entries of the channel", takes_text(got)});
    if (t_int >= 0 && held_at >= 0) held_reached++;
    else tb_error({tag, ": block b + 1 did not ask for row 0 while the INT was under update"});
    check(!has_late(got), {tag, ": a LATE of the channel was queued"});

    // LOST (WEAK) with the command dropped: no state report, no error
    checkpoint(tag);
    chan_expect({tag, " late command behind the INT"}, chan, status_word(
                GA_TRK_ST_LOST, GA_TRK_RS_WEAK, 1'b0));
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq({tag, " CMD_ERR against the model"}, value, trk_model_cmd_err(model));
    check_eq({tag, " CMD_ERR error bits"}, value[3:0], 0);
    check_eq({tag, " state reports"}, rpt_state_count[chan], states);

    // back to IDLE for the next try
    cmd_issue(cmd_plain(GA_TRK_OP_STOP, chan, lead_count()));
    checkpoint({tag, " back to IDLE"});
    chan_expect({tag, " STOP of the LOST channel"}, chan, 32'd0);
  endtask

  task test_gap_lost_cmd();
    coef_t k;

    cycle_limit = 12_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    k = coef_example(1);
    k.lost_n = LOST_N_TEST;
    k.pwr_thr = 65535;
    coef_write(3, k);
    reg_write(GA_TRK_R_IRQ_ENABLE, 32'h3F);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);

    // the STOP three samples after the third epoch on channel 30, then one
    // sample after it, on it and further off, on other channels
    lost_stop_case(0, 30, 3);
    lost_stop_case(1, rng.range(0, 47), 1);
    lost_stop_case(2, rng.range(0, 47), 0);
    lost_stop_case(3, rng.range(0, 47), rng.range(4, 40));

    // a late STOP and a late CONFIG, twice each
    for (int round = 0; round < LATE_ROUNDS; round++)
      lost_late_case(round, round % 2 ? 47 : rng.range(LATE_FILL, 46),
                     round % 2 ? GA_TRK_OP_CONFIG : GA_TRK_OP_STOP);

    note($sformatf("STOP_DONE behind the INT in %0d of %0d rounds, next slot held in %0d of %0d",
                   stop_reached, STOP_ROUNDS, held_reached, LATE_ROUNDS));
    check_eq("c_trk_stop_done_lost: rounds with a STOP_DONE behind the INT", stop_reached,
             STOP_ROUNDS);
    check_eq("c_trk_held_lost: rounds with the next slot held by the INT", held_reached,
             LATE_ROUNDS);
  endtask

  // ---------------------------------------------------------------------------
  // trk_gap_ovr_write: an overrun while the loop engine works on a command entry
  // ---------------------------------------------------------------------------
  // 46 to 48 channels are live at the nominal rate. Most started in block B,
  // so their first integrations end in block X = B + 8. Channel 35 and four
  // more of channels 28 to 47 START in the first half of X, one running
  // channel of 36 to 45 STOPs in the second half of X, another (of 2 to 12,
  // or of 36 to 45 if LATE is the target) has a STOP that is too late for X,
  // and a TIC of period 8 blocks is in B and in X. The channels after a
  // START or a STOP in X thus queue nothing within 8 cycles of its entry.
  // After the last sample of X comes a random gap, then 2,047 samples at one
  // per cycle, and the last sample of X + 1 is held until an entry of the
  // target type is offered to the idle loop engine, then for a planned
  // delay, so X + 1 overruns at a chosen point of the engine's work on that
  // entry. The model holds the entries of X, and the cut gives it those the
  // DUT took before the overrun: an entry cut before it was taken is dropped
  // (design specification 4.1, 4.9). +wr_type=T +wr_delay=D runs one
  // attempt, and +eng_trace_at=N prints the engine cycle by cycle around
  // overrun N.
  // verilog_format: off
  localparam integer WR_STARTS   = 5;
  localparam integer WR_GAP_MAX  = 1500;
  localparam integer WR_TRIG_MAX = 9000;
  localparam integer ROLE_RUN    = 0;
  localparam integer ROLE_START  = 1;
  localparam integer ROLE_STOP   = 2;
  localparam integer ROLE_LATE   = 3;
  localparam integer ROLE_IDLE   = 4;
  // verilog_format: on

  // overruns by the type of the entry in the engine: any point, in its row
  // writes with a row left (an INT: in its row writes after it was taken),
  // and with its rows written but the entry not taken
  int wr_started[6] = '{0, 0, 0, 0, 0, 0};
  int wr_writing[6] = '{0, 0, 0, 0, 0, 0};
  int wr_rows_done[6] = '{0, 0, 0, 0, 0, 0};
  int snap_whole = 0;

  // An entry of type etype is offered to the idle engine, which starts on it
  // in the next cycle
  function bit entry_offered(int etype);
    return u_dut.corr_q_valid && int'(u_dut.corr_q_type) == etype && u_dut.u_loop.eng_idle;
  endfunction

  function string type_name(int etype);
    case (etype)
      0: return "INT";
      1: return "START_DONE";
      2: return "STOP_DONE";
      3: return "LATE";
      4: return "SNAP";
      5: return "SET_DONE";
      default: return "none";
    endcase
  endfunction

  task write_attempt(int attempt, int etype, int delay);
    longint      block_b;
    longint      block_x;
    longint      last;
    int          role       [GA_TRK_CHANNELS];
    bit          processed  [GA_TRK_CHANNELS];
    int          n;
    int          ch;
    int          stop_ch;
    int          late_ch;
    int          gap = rng.range(0, WR_GAP_MAX);
    int          waited = 0;
    int          ovr_before;
    int          done;
    int          held;
    int          etype_seen;
    int          chan_seen;
    int          n_int = 0;
    int          hit = -1;
    int          trace_at;
    logic [31:0] seq_before;
    logic [31:0] lo, hi;
    longint unsigned snaps;
    bit          err;
    bit          late_done;
    cmd_t        c;
    logic [31:0] value;
    logic [31:0] want;
    string       tag = $sformatf("attempt %0d", attempt);

    // prompt reports of 8 channels and every state report fit the FIFO
    reg_write(GA_TRK_R_RPT_EN_LO, 32'h0000_00FF);
    reg_write(GA_TRK_R_RPT_EN_HI, 32'h0);
    reg_write(GA_TRK_R_IRQ_ENABLE, 32'h2C);
    bank_enable(1'b1);
    reg_read(GA_TRK_R_STATUS, value);
    check_eq({tag, " STATUS after the enable"}, value[2:0], 3'b001);
    for (int i = 0; i < GA_TRK_CHANNELS; i++) chan_expect({tag, " after the enable"}, i, 32'd0);
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq({tag, " CMD_ERR after the enable"}, value, trk_model_cmd_err(model));
    fe_mode = FE_NOMINAL;
    run_samples(600);

    block_b = block_ahead();
    block_x = block_b + 8 * GA_TRK_BLOCK_SMP;
    foreach (role[i]) role[i] = ROLE_RUN;
    role[35] = ROLE_START;
    n = 1;
    while (n < WR_STARTS) begin
      ch = rng.range(28, 47);
      if (role[ch] == ROLE_RUN) begin
        role[ch] = ROLE_START;
        n++;
      end
    end
    do stop_ch = rng.range(36, 45);
    while (role[stop_ch] != ROLE_RUN || role[stop_ch + 1] == ROLE_START);
    role[stop_ch] = ROLE_STOP;
    do late_ch = etype == int'(GA_TRK_Q_LATE) ? rng.range(36, 45) : rng.range(2, 12);
    while (role[late_ch] != ROLE_RUN);
    role[late_ch] = ROLE_LATE;
    repeat (rng.range(0, 2)) begin
      do ch = rng.range(0, GA_TRK_CHANNELS - 1); while (role[ch] != ROLE_RUN);
      role[ch] = ROLE_IDLE;
    end
    for (int i = 0; i < GA_TRK_CHANNELS; i++)
      if (role[i] == ROLE_START)
        cmd_issue(cmd_blind(i, block_x + rng.range(0, GA_TRK_BLOCK_SMP / 2 - 1), 0, 0, 1));
      else if (role[i] != ROLE_IDLE)
        cmd_issue(cmd_blind(i, block_b + rng.range(80, 1967), 0, 0, 1));
    tic_arm(block_b + rng.range(0, GA_TRK_BLOCK_SMP - 1), 8 * GA_TRK_BLOCK_SMP);
    run_samples(block_b + 2 * GA_TRK_BLOCK_SMP - longint'(fe_next));
    cmd_issue(cmd_plain(GA_TRK_OP_STOP, stop_ch, block_x + rng.range(GA_TRK_BLOCK_SMP / 2,
                                                                      GA_TRK_BLOCK_SMP - 1)));
    checkpoint({tag, " running"});

    // block X is held in the model, and its entries are counted as the
    // engine takes them; block X - 1 has none
    wait_count(block_x + 1000);
    rpt_drain();
    reg_read(GA_TRK_R_SEQ, seq_before);
    service_reports = 1'b0;
    service_sets = 1'b0;
    trk_model_overrun_hold(model);
    words_hold = 1'b1;
    held_chan.delete();
    held_words.delete();
    oq_type.delete();
    oq_chan.delete();
    oq_ovr = 1'b0;
    oq_on = 1'b1;

    // a STOP too late for X, written with the bus stopped before its last sample
    wait_count(block_x + GA_TRK_BLOCK_SMP - 1);
    bus_pause(last);
    c = cmd_plain(GA_TRK_OP_STOP, late_ch, last - CMD_LEAD - rng.range(1, 1000));
    cmd_stage(c);
    cmd_write(c.op, c.chan, err);
    check(!err, {tag, ": late STOP refused at the write"});
    wait_not_busy();

    // the last sample of X, a gap, X + 1 at one per cycle but its last sample
    ovr_before = ovr_count;
    drive_to(block_x + GA_TRK_BLOCK_SMP);
    wait_cycles(gap);
    if (!$value$plusargs("eng_trace_at=%d", trace_at)) trace_at = -1;
    eng_trace = trace_at == attempt;
    drive_to(block_x + 2 * GA_TRK_BLOCK_SMP - 1);
    while (waited < WR_TRIG_MAX && !entry_offered(etype)) begin
      @(negedge clk);
      waited++;
    end
    check(waited < WR_TRIG_MAX, $sformatf("%s: no %s offered after the fast samples", tag,
                                          type_name(etype)));
    repeat (delay) @(negedge clk);
    drive_to(block_x + 2 * GA_TRK_BLOCK_SMP);
    wait_cycles(40);
    eng_trace = 1'b0;
    wait_cycles(QUIET_CYCLES);
    if (ovr_count == ovr_before)
      fail_now({tag, ": the correlator finished X before X + 1 was complete"});
    check_eq({tag, " overruns"}, ovr_count - ovr_before, 1);
    check(oq_ovr, {tag, ": no overrun seen by the queue monitor"});
    oq_on = 1'b0;
    reg_read(GA_TRK_R_STATUS, value);
    check_eq({tag, " STATUS after the overrun"}, value[2:0], 3'b011);

    // What the engine was doing at the overrun. An entry that clears a
    // command writes control rows 1 and 2 (design specification, 5).
    if (!ov_idle && ov_entry && ov_kind == ENG_KIND_INT) begin
      hit = int'(GA_TRK_Q_INT);
      wr_started[hit]++;
      if (ov_state == ENG_ST_WRITE) wr_writing[hit]++;
    end else if (ov_valid && !ov_idle && ov_entry && ov_eng_chan == ov_chan) begin
      hit = ov_type;
      wr_started[hit]++;
      if (hit != ENT_SNAP && ov_state == ENG_ST_WRITE && ov_rows < 2) wr_writing[hit]++;
      else if (hit != ENT_SNAP && ov_rows >= 2) wr_rows_done[hit]++;
    end
    note($sformatf({"%s: gap %0d, %s + %0d cycles, overrun with %0d entries of X taken,",
                    " queue %0d %s ch %0d, engine %s ch %0d state %0d kind %0d rows %0d"}, tag,
                   gap, type_name(etype), delay, oq_type.size(), ov_valid, type_name(ov_type),
                   ov_chan, ov_idle ? "idle" : ov_entry ? "on an entry" : "on a command",
                   ov_eng_chan, ov_state, ov_kind, ov_rows));

    // The entries the DUT took are a prefix of the model's entries of X. A
    // SNAP whose rows had begun at the overrun is written whole, and the
    // written vector of the set begun in X shows it.
    reg_read(GA_TRK_R_WRITTEN_LO, lo);
    reg_read(GA_TRK_R_WRITTEN_HI, hi);
    reg_read(GA_TRK_R_SEQ, value);
    snaps = value != seq_before ? {hi, lo} : 64'd0;
    done = oq_type.size();
    if (trk_model_held_entry(model, done, etype_seen, chan_seen) != 0 &&
        etype_seen == ENT_SNAP && snaps[chan_seen]) begin
      note($sformatf("%s: SNAP of channel %0d in progress at the overrun, written whole", tag,
                     chan_seen));
      snap_whole++;
      done++;
    end
    foreach (processed[i]) processed[i] = 1'b0;
    foreach (oq_type[i]) begin
      if (trk_model_held_entry(model, i, etype_seen, chan_seen) == 0) begin
        tb_error($sformatf("%s: entry %0d (%s of channel %0d) taken, the model has no such entry",
                           tag, i, type_name(oq_type[i]), oq_chan[i]));
        continue;
      end
      check(etype_seen == oq_type[i] && (etype_seen == int'(GA_TRK_Q_SET_DONE) ||
                                         chan_seen == oq_chan[i]), $sformatf(
            "%s: entry %0d taken is %s of channel %0d, the model's is %s of channel %0d", tag, i,
            type_name(oq_type[i]), oq_chan[i], type_name(etype_seen), chan_seen));
      if (oq_type[i] == int'(GA_TRK_Q_INT)) n_int++;
      if (oq_type[i] != int'(GA_TRK_Q_SET_DONE) && oq_chan[i] < GA_TRK_CHANNELS)
        if (oq_type[i] == int'(GA_TRK_Q_STOP_DONE) || oq_type[i] == int'(GA_TRK_Q_LATE))
          processed[oq_chan[i]] = 1'b1;
    end
    check_eq({tag, " integration updates against the INT entries taken"}, held_chan.size(),
             n_int);
    words_hold = 1'b0;
    held = trk_model_overrun_cut(model, done);
    check(held > done, $sformatf("%s: %0d entries of X held, %0d taken: none was pending", tag,
                                 held, done));
    words_pull();
    foreach (held_chan[i]) begin
      if (word_q[held_chan[i]].size() == 0)
        tb_error($sformatf("%s: channel %0d NCO words at the overrun the model did not make", tag,
                           held_chan[i]));
      else words_compare(held_chan[i], held_words[i]);
    end

    // reports in order, every live channel LOST (OVERRUN) last
    foreach (rpt_last_state[i]) rpt_last_state[i] = 64'd0;
    meas_now({tag, " after the overrun"});
    rpt_pull();
    check(rpt_expect.size() <= GA_TRK_FIFO_DEPTH, $sformatf(
          "%s: %0d reports expected after the overrun", tag, rpt_expect.size()));
    rpt_drain();
    rpt_pull();
    check_eq({tag, " reports left after the overrun"}, rpt_expect.size(), 0);
    rpt_expect.delete();
    late_done = processed[late_ch];
    for (int i = 0; i < GA_TRK_CHANNELS; i++) begin
      reg_read(GA_TRK_R_CHAN_STS + 14'(4 * i), value);
      check_eq($sformatf("%s CHAN_STATUS %0d against the model", tag, i), value,
               trk_model_status(model, i));
      want = role[i] == ROLE_IDLE ? 32'd0 :
          role[i] == ROLE_STOP && processed[i] ? 32'd0 :
          role[i] == ROLE_LATE && processed[i] ?
          status_word(GA_TRK_ST_LOST, GA_TRK_RS_LATE, 1'b0) :
          status_word(GA_TRK_ST_LOST, GA_TRK_RS_OVERRUN, 1'b0);
      check_eq($sformatf("%s CHAN_STATUS %0d", tag, i), value, want);
      if (want == status_word(GA_TRK_ST_LOST, GA_TRK_RS_OVERRUN, 1'b0))
        check_eq($sformatf("%s last state report of channel %0d", tag, i),
                 rpt_last_state[i][57:53], {GA_TRK_RS_OVERRUN, GA_TRK_ST_LOST});
    end
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq({tag, " CMD_ERR against the model"}, value, trk_model_cmd_err(model));
    check_eq({tag, " CMD_ERR.LATE"}, value[3], late_done);
    irq_now({tag, " after the overrun"});
    reg_read(GA_TRK_R_IRQ_STATUS, value);
    check(value[GA_TRK_IRQ_OVR], {tag, ": IRQ_STATUS.OVR not set by the overrun"});
    words_pull();
    for (int i = 0; i < GA_TRK_CHANNELS; i++)
      check_eq($sformatf("%s channel %0d NCO words left", tag, i), word_q[i].size(), 0);

    // restart
    bank_enable(1'b0);
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);
    reg_write(GA_TRK_R_CMD_ERR, 32'h0F);
    service_reports = 1'b1;
    service_sets = 1'b1;
  endtask

  // Delays from the cycle in which the target entry is offered to the idle
  // engine to the cycle in which the last sample is driven. The overrun
  // follows the sample by two cycles, so delay 0 lands in the first cycle of
  // the engine's work on the entry, before its first row write. A
  // START_DONE or STOP_DONE writes its last row 2 to 5 cycles after it
  // starts and is taken in the cycle after, so delays 6 and 7 land after the
  // take. An INT is taken at step 2 and writes its rows about 92 cycles
  // after it starts. The delays between meet the last row write of a
  // START_DONE, STOP_DONE or LATE.
  // verilog_format: off
  localparam int WR_PLAN_TYPE [33] = '{1, 1, 1, 1, 1, 1, 0, 0, 0, 0,  0,  0,  2, 2, 2,
                                       1, 1, 1, 1, 1, 2, 2, 2, 2, 2,  2,  3,  3, 3, 3,
                                       3, 3, 3};
  localparam int WR_PLAN_DELAY[33] = '{0, 0, 0, 0, 6, 7, 0, 1, 2, 90, 91, 92, 0, 0, 7,
                                       1, 2, 3, 4, 5, 1, 2, 3, 4, 5,  6,  0,  1, 2, 3,
                                       4, 5, 6};
  // verilog_format: on

  task test_gap_ovr_write();
    int attempt = 0;
    int etype;
    int delay;

    cycle_limit = 40_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    meas_all();
    if ($value$plusargs("wr_type=%d", etype) && $value$plusargs("wr_delay=%d", delay)) begin
      write_attempt(attempt++, etype, delay);
    end else begin
      foreach (WR_PLAN_TYPE[i]) write_attempt(attempt++, WR_PLAN_TYPE[i], WR_PLAN_DELAY[i]);
    end

    // a complete set after the cut ones
    reg_write(GA_TRK_R_RPT_EN_LO, 32'hFFFF_FFFF);
    reg_write(GA_TRK_R_RPT_EN_HI, 32'h0000_FFFF);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);
    for (int c = 0; c < GA_TRK_CHANNELS; c += 3) cmd_issue(cmd_blind(c, lead_count(), 0, 0, 1));
    tic_arm(lead_count() + 3000, 0);
    run_ms(3.0);
    checkpoint("set after the cuts");
    meas_now("set after the cuts");

    note($sformatf("%0d overruns, %0d SNAPs in progress at the overrun written whole", attempt,
                   snap_whole));
    for (int t = 0; t < 4; t++) begin
      string where = t == 0 ? "after the take" : "with a row left";
      note($sformatf("overruns in %s: %0d, in its row writes %s %0d, after its rows %0d",
                     type_name(t), wr_started[t], where, wr_writing[t], wr_rows_done[t]));
    end
    check(wr_writing[GA_TRK_Q_START_DONE] > 0,
          "c_trk_ovr_start_done_rows: no overrun met a START_DONE with a control row left");
    check(wr_writing[GA_TRK_Q_STOP_DONE] > 0,
          "c_trk_ovr_stop_done_rows: no overrun met a STOP_DONE with a control row left");
    check(wr_writing[GA_TRK_Q_LATE] > 0,
          "c_trk_ovr_late_rows: no overrun met a LATE with a control row left");
    check(wr_rows_done[GA_TRK_Q_START_DONE] + wr_rows_done[GA_TRK_Q_STOP_DONE] +
          wr_rows_done[GA_TRK_Q_LATE] > 0,
          "c_trk_ovr_last_row: no overrun met a command entry after its last row write");
    check(wr_started[GA_TRK_Q_INT] >= 3 && wr_writing[GA_TRK_Q_INT] > 0,
          "c_trk_ovr_int: no overrun met an INT before its take and in its row writes");
  endtask


  // ---------------------------------------------------------------------------
  // trk_gap_stale_cmd: a START taken just after the INT that makes its
  // channel LOST with a command outstanding
  // ---------------------------------------------------------------------------
  // Channel 24 runs on set 3 of trk_gap_lost_cmd, so its third integration
  // makes it LOST (WEAK) with a STOP or CONFIG outstanding. A staged START
  // is written at points swept over that INT. A START taken before the INT
  // is refused (OUTSTANDING). One taken after it finds the channel LOST and
  // puts it in WAIT, and must then act at its sample. In cases 1 and 2 the
  // STOP_DONE of the old command is still behind the INT and must be
  // dropped (design 4.7).
  //
  // Case 1: the STOP three samples after the third epoch, in its block,
  // with the epoch near word 81 as in the reported failure. The INT is
  // taken about 134 cycles after the handover H and the STOP_DONE about 68
  // cycles after it.
  // Case 2: the third epoch in the first 20 words and the STOP in the last
  // 10, so the STOP_DONE is queued at the end of the slot, about 110
  // cycles after the INT is taken.
  // Case 3: a STOP or CONFIG too late for the next block, taken before the
  // INT as in trk_gap_lost_cmd. From the read R of the channel's rows for
  // block b, the INT is taken at about R + 145. The slot of block b + 1
  // asks for row 0 at about R + 204, is held by the update and gives up at
  // about R + 213 once the channel is LOST, so no LATE may be queued. A
  // START written during the update is taken when it ends, at about
  // R + 233, after the slot has given up.
  //
  // Samples come at one per cycle, except while the fillers of case 3 run.
  // The model holds the INT's block. The engine takes a command before its
  // next entry, so the model is given the block just before the write if
  // the channel's INT has been taken or is offered by then, and just after
  // it otherwise. The order the DUT took is checked against that choice.
  // verilog_format: off
  localparam integer STALE_CHAN    = 24;
  localparam integer STALE_D_MAX   = 400;
  localparam integer OUT_REFUSED   = 0;  // taken before the INT, OUTSTANDING
  localparam integer OUT_HELD      = 1;  // taken before the held slot of block b + 1 gave up
  localparam integer OUT_BETWEEN   = 2;  // taken between the INT and the STOP_DONE
  localparam integer OUT_AFTER     = 3;  // taken after the STOP_DONE
  localparam integer OUT_GAVE_UP   = 4;  // taken after the held slot of block b + 1 gave up
  localparam int     STALE_D1[12]  = '{95, 115, 128, 136, 142, 150, 165, 180, 190, 205, 230, 300};
  localparam int     STALE_D2[12]  = '{20, 45, 60, 70, 80, 100, 120, 140, 160, 170, 190, 240};
  localparam int     STALE_D3[9]   = '{110, 150, 190, 205, 210, 215, 225, 235, 260};
  // verilog_format: on

  int stale_out[4][5];
  int stale_held = -1;

  function string outcome_name(int outcome);
    case (outcome)
      OUT_REFUSED: return "refused";
      OUT_HELD:    return "slot held";
      OUT_BETWEEN: return "between";
      OUT_AFTER:   return "after";
      default:     return "slot gave up";
    endcase
  endfunction

  // Take cycle of the first entry of kind of chan in block, or -1
  function longint take_of(int chan, int kind, int block);
    foreach (q_takes[i])
      if (q_takes[i].chan == chan && q_takes[i].kind == kind && q_takes[i].block == block)
        return q_takes[i].at;
    return -1;
  endfunction

  // The engine has taken the channel's INT or is offered it now
  function bit int_started(int chan, int block);
    return take_of(chan, GA_TRK_Q_INT, block) >= 0 ||
        (u_dut.corr_q_valid && int'(u_dut.corr_q_type) == GA_TRK_Q_INT &&
         int'(u_dut.corr_q_chan) == chan);
  endfunction

  task stale_cut(string tag, int chan, int expected);
    if (stale_held >= 0) return;
    stale_held = trk_model_hold_cut(model, 64);
    check_eq({tag, " entries held in the model"}, stale_held, expected);
    check_eq({tag, " model CHAN_STATUS after the held block"}, trk_model_status(model, chan),
             status_word(GA_TRK_ST_LOST, GA_TRK_RS_WEAK, 1'b0));
    model_lost_report(tag, chan);
  endtask

  // CMD write of the staged START with its access phase in cycle at
  task stale_write(string tag, longint at, int chan, int block, int held, output bit after_int);
    apb_close();
    if (cycle >= at - 1) fail_now($sformatf("%s: cycle %0d of the write has passed", tag, at));
    while (cycle < at - 1) drive_edge();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = GA_TRK_R_CMD;
    pwdata = {18'd0, 6'(chan), 6'd0, 2'(GA_TRK_OP_START)};
    drive_edge();
    after_int = int_started(chan, block);
    if (after_int) stale_cut(tag, chan, held);
    penable = 1'b1;
    @(negedge clk);
    check(pready && !pslverr && cycle == at, $sformatf(
          "%s: CMD write ended in cycle %0d with pready %0d pslverr %0d", tag, cycle, pready,
          pslverr));
    apb_open = 1'b1;
    apb_close();
    cmd_count++;
    if (!after_int) stale_cut(tag, chan, held);
  endtask

  task wait_take(string tag, int chan, longint after);
    int waited = 0;
    apb_close();
    while (!(cmd_take_at >= after && cmd_take_chan == chan) && waited < POLL_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    #(DRIVE_DELAY);
    if (cmd_take_at < after) fail_now({tag, ": the command was never taken"});
  endtask

  // Checks of a placement once the command's entry has been taken: a START
  // refused with OUTSTANDING leaves the channel LOST, one taken acts at its
  // sample with one state report (PULL_IN) and no error
  task stale_finish(string tag, int chan, int outcome, int states, cmd_t st);
    logic [31:0] value;
    longint      sb = block_start_of(st.sample);
    cmd_t        stop;

    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq({tag, " CMD_ERR against the model"}, value, trk_model_cmd_err(model));
    if (outcome == OUT_REFUSED) begin
      check_eq({tag, " CMD_ERR"}, value, {18'd0, 6'(chan), 4'd0, 4'b0010});
      chan_expect({tag, " START refused"}, chan, status_word(GA_TRK_ST_LOST, GA_TRK_RS_WEAK,
                                                             1'b0));
      checkpoint(tag);
      check_eq({tag, " state reports"}, rpt_state_count[chan], states);
      reg_write(GA_TRK_R_CMD_ERR, 32'h0F);
      cmd_issue(cmd_plain(GA_TRK_OP_STOP, chan, lead_count()));
      chan_expect({tag, " STOP of the LOST channel"}, chan, 32'd0);
      return;
    end

    check_eq({tag, " CMD_ERR error bits"}, value[3:0], 0);
    chan_expect({tag, " START after the entries"}, chan, status_word(GA_TRK_ST_WAIT,
                                                                     GA_TRK_RS_NONE, 1'b1));
    rpt_drain();
    check_eq({tag, " state reports before the START's sample"}, rpt_state_count[chan], states);
    wait_count(sb);
    chan_expect({tag, " START before its block"}, chan, status_word(GA_TRK_ST_WAIT,
                                                                    GA_TRK_RS_NONE, 1'b1));
    wait_count(sb + GA_TRK_BLOCK_SMP + 1);
    wait_cycles(600);
    chan_expect({tag, " START at its sample"}, chan, status_word(GA_TRK_ST_PULL_IN,
                                                                 GA_TRK_RS_NONE, 1'b0));
    checkpoint(tag);
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq({tag, " CMD_ERR error bits after the START acted"}, value[3:0], 0);
    check_eq({tag, " state reports"}, rpt_state_count[chan], states + 1);
    check_eq({tag, " state report STATE"}, rpt_last_state[chan][55:53], GA_TRK_ST_PULL_IN);

    // back to IDLE for the next placement
    stop = cmd_plain(GA_TRK_OP_STOP, chan, lead_count());
    cmd_issue(stop);
    wait_count(block_start_of(stop.sample) + GA_TRK_BLOCK_SMP + 1);
    wait_cycles(600);
    chan_expect({tag, " back to IDLE"}, chan, 32'd0);
  endtask

  // Cases 1 and 2
  task stale_stop_round(int which, int d);
    string           tag = $sformatf("case %0d, CMD at H + %0d", which + 1, d);
    int              chan = STALE_CHAN;
    real             dopp = random_doppler(3000.0);
    int              off = which == 0 ? rng.range(1280, 1320) : rng.range(40, 300);
    longint          b3;
    longint          target;
    longint          s0;
    longint          tic;
    longint          t3;
    longint          s;
    longint          hand;
    longint          take;
    longint          t_int;
    longint          t_stop;
    int              sig;
    int              states;
    int              ho_prev;
    int              ho_n;
    int              outcome;
    bit              after_int;
    int unsigned     w          [4];
    cmd_t            st;
    q_take_t         got        [$];

    // the third epoch at offset off of block b3, found from a TIC snapshot
    b3 = block_ahead() + 24 * GA_TRK_BLOCK_SMP;
    target = b3 + off - LOST_N_TEST * SMP_PER_MS;
    sig = add_signal(rng.range(1, 32), 45.0, dopp, code_phase_for(dopp, target));
    start_on_signal(chan, sig, target - 8, random_doppler(30.0), rng.uniform(-0.1, 0.1), 0, 0, 3,
                    3, s0);
    tic = s0 + 2 * SMP_PER_MS + 2 * GA_TRK_BLOCK_SMP + rng.range(0, GA_TRK_BLOCK_SMP - 1);
    tic_arm(tic, 0);
    meas_chans.delete();
    meas_chans.push_back(chan);
    wait_count(block_start_of(tic) + GA_TRK_BLOCK_SMP + 1);
    wait_cycles(4);
    check(trk_model_written(model) == 64'd1 << chan, {tag, ": no snapshot at the TIC"});
    for (int i = 0; i < 4; i++) w[i] = trk_model_window(model, chan, i);
    check_eq({tag, " EPOCH at the TIC"}, w[0], LOST_N_TEST - 1);
    t3 = epoch_after(tic, w[1] & 32'h3FF, w[2], w[3]);
    b3 = block_start_of(t3);
    s = which == 0 ? t3 + 3 : b3 + rng.range(1888, 2040);
    check(t3 > tic && s > t3 && block_start_of(s) == b3,
          {tag, ": STOP not after the third epoch in its block"});

    // STOP in time, the START staged for any write up to H + STALE_D_MAX
    chan_expect({tag, " before the STOP"}, chan, status_word(GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE,
                                                             1'b0));
    cmd_issue(cmd_plain(GA_TRK_OP_STOP, chan, s));
    reg_write(GA_TRK_R_CMD_ERR, 32'h0F);
    st = cmd_blind(chan, b3 + GA_TRK_BLOCK_SMP + STALE_D_MAX + CMD_LEAD + CMD_MARGIN, 0, 0, 1);
    cmd_stage(st);

    // the STOP's block held in the model, the START written at H + d
    wait_count(b3 + 2);
    wait_cycles(4);
    service_reports = 1'b0;
    service_sets = 1'b0;
    q_takes.delete();
    row0_asks.delete();
    q_log = 1'b1;
    states = rpt_state_count[chan];
    stale_held = -1;
    trk_model_overrun_hold(model);
    ho_prev = handovers;
    apb_close();
    while (handovers == ho_prev) @(negedge clk);
    hand = handover_at;
    ho_n = handovers;
    check(longint'(fe_next) - (b3 + GA_TRK_BLOCK_SMP) < 16,
          {tag, ": handover not of the STOP's block"});
    stale_write(tag, hand + d, chan, ho_n, 2, after_int);
    check(st.sample >= cmd_write_lc + CMD_LEAD, {tag, ": START not in time"});
    service_reports = 1'b1;
    service_sets = 1'b1;
    wait_take(tag, chan, hand + d);
    take = cmd_take_at;
    t_int = take_of(chan, GA_TRK_Q_INT, ho_n);
    if (t_int >= 0 && t_int < take)
      chan_expect({tag, " START taken"}, chan, status_word(GA_TRK_ST_WAIT, GA_TRK_RS_NONE, 1'b1));
    poll_until_idle(tag);

    // the INT and the STOP_DONE in the block, the START's place among them
    chan_takes(chan, got);
    q_log = 1'b0;
    t_int = take_of(chan, GA_TRK_Q_INT, ho_n);
    t_stop = take_of(chan, GA_TRK_Q_STOP_DONE, ho_n);
    if (!(got.size() == 2 && t_int >= 0 && t_stop > t_int))
      tb_error({tag, ": the bank did not queue the INT and then the STOP_DONE in the block:",
                takes_text(got)});
    outcome = t_int < 0 || take < t_int ? OUT_REFUSED : take < t_stop ? OUT_BETWEEN : OUT_AFTER;
    check(after_int == (outcome != OUT_REFUSED), $sformatf(
          "%s: the model was given the START %s the INT, the DUT took it %s", tag,
          after_int ? "after" : "before", outcome == OUT_REFUSED ? "before" : "after"));
    note($sformatf({"%s: %s (epoch word %0d, INT at H + %0d, STOP_DONE at H + %0d,",
                    " START at H + %0d)"}, tag, outcome_name(outcome), (t3 - b3) / 16,
                   t_int - hand, t_stop - hand, take - hand));
    stale_out[which][outcome]++;
    stale_finish(tag, chan, outcome, states, st);
    trk_sig_off(gen, sig);
  endtask

  // Case 3, after lost_late_case
  task stale_late_round(int op, int d);
    string           tag;
    int              chan = STALE_CHAN;
    int              which = op == GA_TRK_OP_STOP ? 2 : 3;
    longint          b;
    longint          ho_at;
    longint          read_at;
    longint          take;
    longint          t_int;
    longint          held_at;
    longint          gave_up;
    int              ho_n;
    int              states;
    int              outcome;
    bit              err;
    bit              after_int;
    bit              released;
    cmd_t            c;
    cmd_t            late;
    cmd_t            st;
    q_take_t         got        [$];

    if (op == GA_TRK_OP_STOP) tag = $sformatf("case 3 STOP, CMD at R + %0d", d);
    else tag = $sformatf("case 3 CONFIG, CMD at R + %0d", d);

    // the third epoch in the last word of block b, the fillers ahead of the
    // channel running from block b - 6 at two cycles per sample
    b = block_ahead() + 24 * GA_TRK_BLOCK_SMP;
    c = cmd_plain(GA_TRK_OP_START, chan, b + rng.range(2020, 2036) - LOST_N_TEST * SMP_PER_MS);
    c.carr = carrier_word(IF_HZ);
    c.g2 = g2_for_prn(rng.range(1, 32));
    c.pull = 3;
    c.track = 3;
    cmd_issue(c);
    for (int f = 0; f < LATE_FILL; f++)
      cmd_issue(cmd_blind(f, b - 6 * GA_TRK_BLOCK_SMP + rng.range(16, 2031), 0, 0, 1));
    wait_count(b - 7 * GA_TRK_BLOCK_SMP);
    fe_duty = 50;
    wait_count(b - 4 * GA_TRK_BLOCK_SMP + 64);
    for (int f = 0; f < LATE_FILL; f++)
      cmd_issue(cmd_plain(GA_TRK_OP_STOP, f, b + rng.range(2032, 2047)));
    chan_expect({tag, " before the late command"}, chan, status_word(
                GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE, 1'b0));
    reg_write(GA_TRK_R_CMD_ERR, 32'h0F);
    late = cmd_plain(op, chan, b - rng.range(16, 3 * GA_TRK_BLOCK_SMP));
    late.len = 1;
    late.pull = 3;
    late.track = 3;
    cmd_stage(late);

    // block b held in the model; block b + 1 but its last sample at once
    wait_count(b + 2);
    wait_cycles(4);
    service_reports = 1'b0;
    service_sets = 1'b0;
    q_takes.delete();
    row0_asks.delete();
    q_log = 1'b1;
    states = rpt_state_count[chan];
    stale_held = -1;
    trk_model_overrun_hold(model);
    wait_count(b + GA_TRK_BLOCK_SMP);
    drive_to(b + 2 * GA_TRK_BLOCK_SMP - 1);
    ho_at = handover_at;
    ho_n = handovers;

    // the late command just after the rows are read for block b, then the START staged
    poll_until_read(chan, ho_at, tag);
    read_at = ctl_read_at[chan];
    apb_idle_max = 0;
    cmd_write(late.op, chan, err);
    apb_idle_max = 3;
    check(!err, {tag, ": late command refused at the write"});
    check(late.sample < cmd_write_lc - CMD_LEAD, {tag, ": late command not too late"});
    wait_take(tag, chan, read_at);
    st = cmd_blind(chan, b + 2 * GA_TRK_BLOCK_SMP + CMD_LEAD + CMD_MARGIN + STALE_D_MAX, 0, 0, 1);
    cmd_stage(st);

    // the START at R + d; block b + 1 handed over as soon as the INT is taken
    released = 1'b0;
    apb_close();
    while (cycle < read_at + d - 2) begin
      drive_edge();
      if (!released && !u_dut.corr_busy) begin
        stale_cut(tag, chan, LATE_FILL + 1);
        fe_mode = FE_RANDOM;
        fe_duty = 100;
        released = 1'b1;
      end
    end
    stale_write(tag, read_at + d, chan, ho_n, LATE_FILL + 1, after_int);
    check(st.sample >= cmd_write_lc + CMD_LEAD, {tag, ": START not in time"});
    while (!released) begin
      drive_edge();
      if (!u_dut.corr_busy) begin
        fe_mode = FE_RANDOM;
        fe_duty = 100;
        released = 1'b1;
      end
    end
    service_reports = 1'b1;
    service_sets = 1'b1;
    wait_take(tag, chan, read_at + d);
    take = cmd_take_at;
    t_int = take_of(chan, GA_TRK_Q_INT, ho_n);
    if (t_int >= 0 && t_int < take)
      chan_expect({tag, " START taken"}, chan, status_word(GA_TRK_ST_WAIT, GA_TRK_RS_NONE, 1'b1));
    run_samples(2 * GA_TRK_BLOCK_SMP);

    // the INT alone, the slot of block b + 1 held by it, the START's place
    chan_takes(chan, got);
    q_log = 1'b0;
    t_int = take_of(chan, GA_TRK_Q_INT, ho_n);
    held_at = row0_held_at(chan, ho_n + 1, t_int);
    gave_up = row0_gave_up_at(chan, ho_n + 1);
    if (t_int < 0) tb_error({tag, ": no INT of the channel in block b:", takes_text(got)});
    if (held_at < 0)
      tb_error({tag, ": block b + 1 did not ask for row 0 while the INT was under update"});
    check(!has_late(got), {tag, ": a LATE of the channel was queued:", takes_text(got)});
    outcome = t_int < 0 || take < t_int ? OUT_REFUSED :
        held_at >= 0 && gave_up >= 0 && take >= gave_up ? OUT_GAVE_UP : OUT_HELD;
    check(after_int == (outcome != OUT_REFUSED), $sformatf(
          "%s: the model was given the START %s the INT, the DUT took it %s", tag,
          after_int ? "after" : "before", outcome == OUT_REFUSED ? "before" : "after"));
    note($sformatf({"%s: %s (INT at R + %0d, row 0 asked at R + %0d, given up at R + %0d,",
                    " START at R + %0d)"}, tag, outcome_name(outcome), t_int - read_at,
                   held_at < 0 ? -1 : held_at - read_at, gave_up < 0 ? -1 : gave_up - read_at,
                   take - read_at));
    stale_out[which][outcome]++;
    stale_finish(tag, chan, outcome, states, st);
  endtask

  task test_gap_stale_cmd();
    coef_t k;

    cycle_limit = 20_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    k = coef_example(1);
    k.lost_n = LOST_N_TEST;
    k.pwr_thr = 65535;
    coef_write(3, k);
    reg_write(GA_TRK_R_IRQ_ENABLE, 32'h3F);
    bank_enable(1'b1);
    fe_mode = FE_RANDOM;
    fe_duty = 100;
    run_samples(600);

    foreach (STALE_D1[i]) stale_stop_round(0, STALE_D1[i]);
    foreach (STALE_D2[i]) stale_stop_round(1, STALE_D2[i]);
    foreach (STALE_D3[i]) stale_late_round(GA_TRK_OP_STOP, STALE_D3[i]);
    foreach (STALE_D3[i]) stale_late_round(GA_TRK_OP_CONFIG, STALE_D3[i]);

    for (int i = 0; i < 2; i++) begin
      string name = $sformatf("case %0d", i + 1);
      note($sformatf("%s: refused %0d, between %0d, after %0d", name, stale_out[i][OUT_REFUSED],
                     stale_out[i][OUT_BETWEEN], stale_out[i][OUT_AFTER]));
      check(stale_out[i][OUT_BETWEEN] > 0, $sformatf(
            "c_trk_stale_cmd: %s never took the START between the INT and the command's entry",
            name));
      check(stale_out[i][OUT_REFUSED] > 0 && stale_out[i][OUT_AFTER] > 0, $sformatf(
            "%s: the writes did not reach both sides of the window", name));
    end

    for (int i = 2; i < 4; i++) begin
      string name = i == 2 ? "case 3 STOP" : "case 3 CONFIG";
      note($sformatf("%s: refused %0d, slot held %0d, slot gave up %0d", name,
                     stale_out[i][OUT_REFUSED], stale_out[i][OUT_HELD], stale_out[i][OUT_GAVE_UP]));
      check(stale_out[i][OUT_GAVE_UP] > 0, $sformatf(
            "c_trk_stale_held: %s never took the START after the held slot gave up", name));
      check(stale_out[i][OUT_REFUSED] > 0, {name, ": no START was taken before the INT"});
    end
  endtask

endclass
