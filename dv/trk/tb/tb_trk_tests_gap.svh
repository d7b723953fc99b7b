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
      "trk_gap_ovr_write":  test_gap_ovr_write();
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
  // attempt, +wr_full adds the delays the plan leaves out, and
  // +eng_trace_at=N prints the engine cycle by cycle around overrun N.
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
  // take. An INT is taken at step 2 and writes its rows about 68 cycles
  // after it starts. +wr_full adds the delays between, where the overrun can
  // meet the last row write, and LATE entries.
  // verilog_format: off
  localparam int WR_PLAN_TYPE [15] = '{1, 1, 1, 1, 1, 1, 0, 0, 0, 0,  0,  0,  2, 2, 2};
  localparam int WR_PLAN_DELAY[15] = '{0, 0, 0, 0, 6, 7, 0, 1, 2, 66, 67, 68, 0, 0, 7};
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
      if ($test$plusargs("wr_full")) begin
        for (int d = 1; d < 6; d++) write_attempt(attempt++, int'(GA_TRK_Q_START_DONE), d);
        for (int d = 1; d < 7; d++) write_attempt(attempt++, int'(GA_TRK_Q_STOP_DONE), d);
        for (int d = 0; d < 7; d++) write_attempt(attempt++, int'(GA_TRK_Q_LATE), d);
      end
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
    check(wr_started[GA_TRK_Q_INT] >= 3 && wr_writing[GA_TRK_Q_INT] > 0,
          "c_trk_ovr_int: no overrun met an INT before its take and in its row writes");
  endtask

endclass
