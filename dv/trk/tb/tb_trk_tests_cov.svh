// =============================================================================
// tb_trk_tests_cov.svh : coverage tests of the tracking bank
// =============================================================================

// Control row asks of one channel, its CMD writes and its command starts, by
// the names of the unit ports, sampled in the middle of the cycle. A slot can
// drop and raise its row 0 ask while it waits at the interlock, so an ask
// starts a new slot only after a gap of more than LOCK_GAP cycles, half a
// block at one sample per cycle.
localparam integer LOCK_GAP = GA_TRK_BLOCK_SMP / 2;

int     lock_chan = -1;
int     lock_asks = 0;
longint lock_req0 = -1;
longint lock_gnt0 = -1;
longint lock_gnt2 = -1;
longint lock_write_at = -1;
int     lock_write_row = -1;
longint lock_start_at = -1;
bit     lock_start_row0 = 1'b0;
longint lock_last0 = -1;

always @(negedge clk) begin
  bit ask;
  int row;
  if (mon_on && lock_chan >= 0) begin
    ask = u_dut.u_loop.u_ctl.corr_ctl_req &&
        int'(u_dut.u_loop.u_ctl.corr_ctl_addr[7:2]) == lock_chan;
    row = int'(u_dut.u_loop.u_ctl.corr_ctl_addr[1:0]);
    if (ask && row == 0) begin
      if (lock_last0 < 0 || cycle - lock_last0 > LOCK_GAP) begin
        lock_asks++;
        lock_req0 = cycle;
        lock_gnt0 = -1;
        lock_gnt2 = -1;
      end
      lock_last0 = cycle;
    end
    if (ask && u_dut.u_loop.u_ctl.loop_ctl_gnt) begin
      if (row == 0) lock_gnt0 = cycle;
      if (row == 2) lock_gnt2 = cycle;
    end

    if (psel && penable && pready && pwrite && paddr == GA_TRK_R_CMD &&
        int'(pwdata[13:8]) == lock_chan) begin
      lock_write_at  = cycle;
      lock_write_row = ask ? row : -1;
    end
    if (u_dut.u_loop.u_seq.cmd_start && int'(u_dut.u_loop.u_seq.regs_cmd_chan) == lock_chan) begin
      lock_start_at   = cycle;
      lock_start_row0 = ask && row == 0;
    end
  end
end

class trk_tests_cov extends trk_tests_err;

  task run(string name);
    case (name)
      "trk_cov_limits":    test_cov_limits();
      "trk_cov_tic":       test_cov_tic();
      "trk_cov_interlock": test_cov_interlock();
      "trk_cov_ovr_read":  test_cov_ovr_read();
      default:             super.run(name);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // trk_cov_limits: loop integrators and code word at their limits
  // ---------------------------------------------------------------------------
  // Gains at full scale with no shift move an integrator by up to 2^31 per
  // update, so the channels start with the frequency integrator or the code
  // word next to its limit. LOST_N 0 keeps every channel running on noise.
  localparam logic [31:0] CARR_TOP = 32'h7FFF_FFF0;
  localparam logic [31:0] CARR_BOTTOM = 32'h8000_0010;

  function coef_t coef_full(int index, bit fll_2q);
    coef_t k = coef_example(index);
    k.k1 = 65535;
    k.k2 = 65535;
    k.k3 = 65535;
    k.f1 = 65535;
    k.f2 = 65535;
    k.d1 = 65535;
    k.d2 = 65535;
    k.s1 = 0;
    k.s2 = 0;
    k.s3 = 0;
    k.sf1 = 0;
    k.sf2 = 0;
    k.sd1 = 0;
    k.sd2 = 0;
    k.fll_2q = fll_2q;
    k.lost_n = 0;
    return k;
  endfunction

  task test_cov_limits();
    cmd_t c;
    int   lengths[6] = '{2, 3, 0, 1, 0, 4};

    cycle_limit = 6_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    meas_all();
    coef_write(0, coef_full(0, 1'b1));
    coef_write(1, coef_full(1, 1'b0));

    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);

    // Channels 0 to 5: carrier word at the top, at the bottom, code word at
    // the top and bottom of its range, then both at the top. Channel 5
    // integrates over 10 ms, the others over 4, 5, 1 and 2 ms.
    for (int chan = 0; chan < 6; chan++) begin
      c = cmd_blind(chan, lead_count(), lengths[chan], chan % 2, 1 - chan % 2);
      case (chan)
        0, 5: c.carr = CARR_TOP;
        1: c.carr = CARR_BOTTOM;
        default: ;
      endcase
      case (chan)
        2, 5: c.code = GA_TRK_CODE_MAX;
        3: c.code = GA_TRK_CODE_MIN;
        default: ;
      endcase
      c.frac = rng.next() % c.code;
      cmd_issue(c);
    end
    tic_arm(lead_count() + SMP_PER_MS, 5 * SMP_PER_MS);

    run_ms(21.0);
    checkpoint("limits, 20 ms");
    for (int chan = 0; chan < 6; chan++) check_running("limits", chan);
    run_ms(20.0);
  endtask

  // ---------------------------------------------------------------------------
  // trk_cov_tic: TIC in a processed block, in lanes 0 and 15, and re-armed
  // across block handovers
  // ---------------------------------------------------------------------------
  task tic_wait_set(string where, int unsigned seq_before);
    logic [31:0] seq;
    longint      start = cycle;
    forever begin
      run_samples(GA_TRK_BLOCK_SMP);
      reg_read(GA_TRK_R_SEQ, seq);
      if (!seq[0] && seq != seq_before) break;
      if (cycle - start > 40 * GA_TRK_BLOCK_SMP) begin
        tb_error({where, ": no measurement set"});
        break;
      end
    end
    checkpoint(where);
  endtask

  task test_cov_tic();
    logic [31:0] seq_before;
    logic [31:0] seq_after;
    longint      tic;
    longint      block_t;

    cycle_limit = 6_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    meas_all();
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);
    for (int chan = 0; chan < 4; chan++) cmd_issue(cmd_blind(chan, lead_count(), 0, 0, 1));
    run_ms(2.0);
    checkpoint("running");

    // A single TIC in a processed block is disarmed without a set.
    reg_read(GA_TRK_R_SEQ, seq_before);
    tic_arm(longint'(fe_next) - 4 * GA_TRK_BLOCK_SMP - rng.range(0, 2047), 0);
    run_ms(2.0);
    checkpoint("single TIC in the past");
    reg_read(GA_TRK_R_SEQ, seq_after);
    check_eq("SEQ after a single TIC in a processed block", seq_after, seq_before);

    // A periodic one steps once per block until it lies ahead, then makes sets.
    tic_arm(longint'(fe_next) - 5 * GA_TRK_BLOCK_SMP - rng.range(0, 2047), 3 * GA_TRK_BLOCK_SMP + 7);
    tic_wait_set("periodic TIC from the past", seq_after);
    tic_arm(0, 0);
    run_ms(1.0);
    checkpoint("periodic TIC stopped");

    // TIC in lane 0, then in lane 15, of a word inside a block
    for (int lane = 0; lane < 16; lane += 15) begin
      reg_read(GA_TRK_R_SEQ, seq_before);
      block_t = block_start_of(lead_count()) + GA_TRK_BLOCK_SMP;
      tic = block_t + 16 * rng.range(1, 126) + lane;
      tic_arm(tic, 0);
      tic_wait_set($sformatf("TIC in lane %0d", lane), seq_before);
    end

    // The same TIC armed again in back-to-back writes while blocks are
    // handed over, so one write meets the cycle the block copies the TIC.
    reg_read(GA_TRK_R_SEQ, seq_before);
    tic = block_start_of(longint'(fe_next)) + 12 * GA_TRK_BLOCK_SMP + rng.range(0, 2047);
    tic_arm(tic, 0);
    for (int handover = 0; handover < 8; handover++) begin
      wait_fill(2030, 2040);
      wait_cycles(handover % 4);
      apb_idle_max = 0;
      repeat (60) reg_write(GA_TRK_R_TIC_HI, {16'd0, tic[47:32]});
      apb_idle_max = 3;
    end
    tic_wait_set("TIC armed again at handovers", seq_before);
  endtask

  // ---------------------------------------------------------------------------
  // trk_cov_interlock: commands taken while the correlator reads the rows
  // ---------------------------------------------------------------------------
  // Channel 0 is stopped and started again with each CMD write swept over
  // the cycles around the handover of a block, where slot 0 reads its
  // control rows. A STOP or START under way holds that read.
  bit err_unused;

  task interlock_write(int step, cmd_t c);
    cmd_stage(c);
    wait_fill(2047 - step / 4, 2048 - step / 4);
    wait_cycles(step % 4);
    cmd_write(c.op, c.chan, err_unused);
    check(!err_unused, $sformatf("command %0d of channel 0 refused at the write", c.op));
  endtask

  // Channel 0 is then stopped, so no slot runs ahead of slot 1 and its ask
  // lies at the same cycle of every block. Running channel 1 gets a STOP, and
  // later a CONFIG, written at every offset from LOCK_FIRST to LOCK_LAST
  // cycles from the first row 0 ask of its slot. The bus runs at one sample
  // per cycle, so a block lasts exactly 2,048 cycles and the write is placed
  // 2,048 cycles after the ask of the block before. Every command lies at
  // least 4,096 samples ahead of its write.
  // verilog_format: off
  localparam integer LOCK_CHAN   = 1;
  localparam integer LOCK_FIRST  = -14;
  localparam integer LOCK_LAST   = 7;
  localparam integer LOCK_POLL   = 3 * GA_TRK_BLOCK_SMP;
  // verilog_format: on

  // per command: taken at the row 0 ask, written while rows 1 or 2 are
  // asked, taken before the ask, taken after the row 2 grant
  int lock_reach[2][4];

  function string op_name(int op);
    return op == GA_TRK_OP_STOP ? "STOP" : "CONFIG";
  endfunction

  // Returns the ask count once a new row 0 ask of the channel is seen
  task lock_next_ask(string tag, output int asks);
    int seen = lock_asks;
    int waited = 0;
    apb_close();
    while (lock_asks == seen && waited < LOCK_POLL) begin
      @(negedge clk);
      waited++;
    end
    #(DRIVE_DELAY);
    if (lock_asks == seen) fail_now({tag, ": the slot never asked for row 0"});
    asks = lock_asks;
  endtask

  // CMD write with its access phase in cycle at
  task lock_write(string tag, longint at, int op);
    apb_close();
    if (cycle >= at - 1) fail_now($sformatf("%s: cycle %0d of the write has passed", tag, at));
    while (cycle < at - 1) drive_edge();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = GA_TRK_R_CMD;
    pwdata = {18'd0, 6'(LOCK_CHAN), 6'd0, 2'(op)};
    drive_edge();
    penable = 1'b1;
    @(negedge clk);
    check(pready && !pslverr && cycle == at, $sformatf(
          "%s: CMD write ended in cycle %0d with pready %0d pslverr %0d", tag, cycle, pready,
          pslverr));
    apb_open = 1'b1;
    apb_close();
    cmd_count++;
  endtask

  task lock_judge(string tag, logic [31:0] expected);
    logic [31:0] value;
    chan_expect(tag, LOCK_CHAN, expected);
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq({tag, " CMD_ERR against the model"}, value, trk_model_cmd_err(model));
    check_eq({tag, " CMD_ERR error bits"}, value[3:0], 0);
  endtask

  task lock_place(int op, int offset);
    string       tag = $sformatf("%s at row 0 ask %s%0d", op_name(op), offset < 0 ? "" : "+",
                                 offset);
    int          index = op == GA_TRK_OP_STOP ? 0 : 1;
    bit          other = (offset - LOCK_FIRST) % 2 == 0;
    int          asks;
    int          waited = 0;
    longint      at;
    logic [31:0] value;
    cmd_t        c;

    // staged in the block before the write
    lock_next_ask(tag, asks);
    at = lock_req0 + GA_TRK_BLOCK_SMP + offset;
    c = cmd_plain(op, LOCK_CHAN, longint'(fe_next) + (at - cycle) + CMD_LEAD + CMD_MARGIN +
                  rng.range(0, GA_TRK_BLOCK_SMP - 1));
    // CONFIG to sets 1 and 0 on 2 ms, or back to sets 0 and 1 on 1 ms
    if (op == GA_TRK_OP_CONFIG) begin
      c.len = other ? 1 : 0;
      c.bp = rng.range(0, 19);
      c.pull = other ? 1 : 0;
      c.track = other ? 0 : 1;
    end
    cmd_stage(c);
    lock_write(tag, at, op);
    check(c.sample >= cmd_write_lc + CMD_LEAD, $sformatf(
          "%s: sample 0x%0h is not in time (last sample 0x%0h)", tag, c.sample, cmd_write_lc));

    // take against the next slot
    apb_close();
    while (!(lock_asks > asks && lock_gnt2 >= 0 && lock_start_at >= at) && waited < LOCK_POLL)
    begin
      @(negedge clk);
      waited++;
    end
    #(DRIVE_DELAY);
    if (lock_start_at < at) fail_now({tag, ": the command was never started"});
    if (lock_gnt2 < 0) fail_now({tag, ": the slot never read its rows"});
    if (lock_start_row0) lock_reach[index][0]++;
    if (lock_write_row == 1 || lock_write_row == 2) lock_reach[index][1]++;
    if (lock_start_at < lock_req0) lock_reach[index][2]++;
    if (lock_start_at > lock_gnt2) lock_reach[index][3]++;
    note($sformatf("%s: written at %0d, started at %0d, rows granted at %0d and %0d", tag,
                   lock_write_at - lock_req0, lock_start_at - lock_req0, lock_gnt0 - lock_req0,
                   lock_gnt2 - lock_req0));

    // STOP acted, then a new START
    if (op == GA_TRK_OP_STOP) begin
      run_samples(block_start_of(c.sample) + 2 * GA_TRK_BLOCK_SMP - longint'(fe_next));
      lock_judge(tag, status_word(GA_TRK_ST_IDLE, GA_TRK_RS_NONE, 1'b0));
      c = cmd_blind(LOCK_CHAN, lead_count(), 0, 0, 1);
      cmd_issue(c);
      run_samples(block_start_of(c.sample) + 2 * GA_TRK_BLOCK_SMP - longint'(fe_next));
      lock_judge({tag, ", START after it"}, status_word(GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE, 1'b0));
      return;
    end

    // CONFIG acted at an integration end
    run_samples(c.sample - longint'(fe_next));
    forever begin
      run_samples(GA_TRK_BLOCK_SMP);
      reg_read(GA_TRK_R_CHAN_STS + 14'(4 * LOCK_CHAN), value);
      if (!value[8]) break;
      if (longint'(fe_next) > c.sample + 2 * SMP_PER_MS + 2 * GA_TRK_BLOCK_SMP) begin
        tb_error({tag, ": the CONFIG never acted"});
        break;
      end
    end
    run_samples(GA_TRK_BLOCK_SMP);
    lock_judge(tag, status_word(GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE, 1'b0));
  endtask

  task lock_sweep(int op);
    int    index = op == GA_TRK_OP_STOP ? 0 : 1;
    string name = op == GA_TRK_OP_STOP ? "stop" : "config";

    for (int offset = LOCK_FIRST; offset <= LOCK_LAST; offset++) lock_place(op, offset);
    checkpoint({op_name(op), " sweep of channel 1 done"});
    note($sformatf({"%s: %0d taken at the row 0 ask, %0d written at rows 1 or 2, %0d taken",
                    " before and %0d after the rows"}, op_name(op), lock_reach[index][0],
                   lock_reach[index][1], lock_reach[index][2], lock_reach[index][3]));
    check(lock_reach[index][0] > 0, $sformatf(
          "c_trk_%s_take_row0: no %s taken in a cycle the slot asked for row 0", name,
          op_name(op)));
    check(lock_reach[index][1] > 0, $sformatf(
          "c_trk_%s_write_rows: no %s written while rows 1 or 2 were asked", name, op_name(op)));
    check(lock_reach[index][2] > 0, $sformatf(
          "c_trk_%s_take_before: no %s taken before the slot asked for row 0", name, op_name(op)));
    check(lock_reach[index][3] > 0, $sformatf(
          "c_trk_%s_take_after: no %s taken after the row 2 grant", name, op_name(op)));
  endtask

  task test_cov_interlock();
    cmd_t c;

    cycle_limit = 12_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    meas_all();
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);
    cmd_issue(cmd_blind(0, lead_count(), 0, 0, 1));
    cmd_issue(cmd_blind(1, lead_count(), 0, 0, 1));
    run_samples(3 * GA_TRK_BLOCK_SMP);
    check_running("before the sweep", 0);

    for (int step = 0; step < 24; step++) begin
      c = cmd_plain(GA_TRK_OP_STOP, 0, lead_count() + GA_TRK_BLOCK_SMP);
      interlock_write(step, c);
      run_samples(c.sample + 2 * GA_TRK_BLOCK_SMP - longint'(fe_next));
      chan_expect($sformatf("STOP of step %0d", step), 0, 32'd0);

      c = cmd_blind(0, lead_count() + GA_TRK_BLOCK_SMP, 0, 0, 1);
      interlock_write(step, c);
      run_samples(c.sample + 2 * GA_TRK_BLOCK_SMP - longint'(fe_next));
      chan_expect($sformatf("START of step %0d", step), 0,
                  status_word(GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE, 1'b0));
    end
    checkpoint("sweep done");

    // STOP and CONFIG of running channel 1, slot 0 idle
    c = cmd_plain(GA_TRK_OP_STOP, 0, lead_count());
    cmd_issue(c);
    run_samples(block_start_of(c.sample) + 2 * GA_TRK_BLOCK_SMP - longint'(fe_next));
    chan_expect("STOP before the sweep of channel 1", 0, 32'd0);
    check_running("before the sweep of channel 1", LOCK_CHAN);
    lock_chan = LOCK_CHAN;
    fe_mode = FE_RANDOM;
    fe_duty = 100;
    lock_sweep(GA_TRK_OP_STOP);
    lock_sweep(GA_TRK_OP_CONFIG);
    lock_chan = -1;
  endtask

  // ---------------------------------------------------------------------------
  // trk_cov_ovr_read: overrun while measurement words are read
  // ---------------------------------------------------------------------------
  // The state reports of an overrun meet the cycles in which a read owns the
  // report RAM. No TIC is armed, so every EPOCH word reads zero.
  task test_cov_ovr_read();
    longint      block_b;
    longint      block_n;
    logic [31:0] value;
    int          held;
    int          done;
    int          reads = 0;
    int          chan;

    cycle_limit = 6_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    meas_all();
    reg_write(GA_TRK_R_RPT_EN_LO, 32'h0000_FFFF);
    reg_write(GA_TRK_R_RPT_EN_HI, 32'h0);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);
    block_b = block_ahead();
    start_in_block(0, GA_TRK_CHANNELS - 1, block_b);
    run_samples(block_b + 10 * GA_TRK_BLOCK_SMP - longint'(fe_next));
    checkpoint("48 running");

    // The bus runs at one sample per cycle from the end of block n, so the
    // block after it overruns.
    block_n = block_b + 16 * GA_TRK_BLOCK_SMP;
    wait_count(block_n + 1000);
    service_reports = 1'b0;
    service_sets = 1'b0;
    trk_model_overrun_hold(model);
    words_hold = 1'b1;
    held_chan.delete();
    held_words.delete();
    wait_count(block_n + GA_TRK_BLOCK_SMP);
    fe_mode = FE_RANDOM;
    fe_duty = 100;
    apb_idle_max = 0;
    for (longint stop_at = cycle + GA_TRK_BLOCK_SMP + 3000; cycle < stop_at; reads++) begin
      chan = rng.range(0, GA_TRK_CHANNELS - 1);
      reg_read(GA_TRK_R_MEAS + 14'(32 * chan), value);
      check_eq($sformatf("EPOCH of channel %0d without a set", chan), value, 0);
    end
    apb_idle_max = 3;
    fe_mode = FE_OFF;
    wait_cycles(QUIET_CYCLES);
    note($sformatf("%0d measurement reads during the overrun", reads));

    reg_read(GA_TRK_R_STATUS, value);
    check_eq("STATUS after the overrun", value[2:0], 3'b011);
    done = held_chan.size();
    words_hold = 1'b0;
    held = trk_model_overrun_cut(model, done);
    check(held >= 0, "the model saw no overrun");
    words_pull();
    foreach (held_chan[i]) begin
      if (word_q[held_chan[i]].size() == 0)
        tb_error($sformatf("channel %0d NCO words at the overrun the model did not make",
                           held_chan[i]));
      else words_compare(held_chan[i], held_words[i]);
    end

    rpt_pull();
    rpt_drain();
    rpt_pull();
    check_eq("reports left after the overrun", rpt_expect.size(), 0);
    rpt_expect.delete();
    for (int c = 0; c < GA_TRK_CHANNELS; c++)
      chan_expect("after the overrun", c, status_word(GA_TRK_ST_LOST, GA_TRK_RS_OVERRUN, 1'b0));

    bank_enable(1'b0);
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);
    reg_write(GA_TRK_R_RPT_EN_LO, 32'hFFFF_FFFF);
    reg_write(GA_TRK_R_RPT_EN_HI, 32'h0000_FFFF);
    service_reports = 1'b1;
    service_sets = 1'b1;
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_ms(1.0);
  endtask

endclass
