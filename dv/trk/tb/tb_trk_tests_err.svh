// =============================================================================
// tb_trk_tests_err.svh : error, limit and reset tests of the tracking bank
// =============================================================================

class trk_tests_err extends trk_tests;

  task run(string name);
    case (name)
      "trk_err_cmd":     test_err_cmd();
      "trk_err_window":  test_err_window();
      "trk_err_overrun": test_err_overrun();
      "trk_err_fifo":    test_err_fifo();
      "trk_err_sat":     test_err_sat();
      "trk_err_seq":     test_err_seq();
      "trk_err_reset":   test_err_reset();
      default:           super.run(name);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Common helpers
  // ---------------------------------------------------------------------------
  int paused_mode;

  function longint block_fill();
    return (longint'(fe_next) - block0) % GA_TRK_BLOCK_SMP;
  endfunction

  function longint block_start_of(longint count);
    return block0 + GA_TRK_BLOCK_SMP * ((count - block0) / GA_TRK_BLOCK_SMP);
  endfunction

  // Reports and sets are read on the way while the target is far off.
  task service_gap();
    if (service_reports) rpt_drain();
    if (service_sets) set_poll();
    wait_cycles(100);
  endtask

  // Waits until the samples of the block being filled reach lo to hi - 1
  task wait_fill(int lo, int hi);
    longint f;
    forever begin
      f = block_fill();
      if (f >= lo && f < hi) break;
      if ((lo - f + GA_TRK_BLOCK_SMP) % GA_TRK_BLOCK_SMP > 300) service_gap();
      else wait_cycles(1);
    end
  endtask

  task wait_count(longint count);
    while (longint'(fe_next) < count) begin
      if (count - longint'(fe_next) > 300) service_gap();
      else wait_cycles(1);
    end
  endtask

  // The bus stops for the command write, so the last accepted sample a is
  // known before the sample count is chosen.
  task bus_pause(output longint last);
    apb_close();
    paused_mode = fe_mode;
    fe_mode = FE_OFF;
    wait_cycles(3);
    last = longint'(fe_next) - 1;
  endtask

  task bus_resume();
    fe_mode = paused_mode;
  endtask

  task cmd_err_expect(string where, int chan, logic [3:0] bits);
    logic [31:0] value;
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq({where, " CMD_ERR against the model"}, value, trk_model_cmd_err(model));
    check_eq({where, " CMD_ERR"}, value, {18'd0, 6'(chan), 4'd0, bits});
    reg_write(GA_TRK_R_CMD_ERR, 32'h0F);
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);
  endtask

  task chan_expect(string where, int chan, logic [31:0] expected);
    logic [31:0] value;
    reg_read(GA_TRK_R_CHAN_STS + 14'(4 * chan), value);
    check_eq($sformatf("%s CHAN_STATUS %0d against the model", where, chan), value,
             trk_model_status(model, chan));
    check_eq($sformatf("%s CHAN_STATUS %0d", where, chan), value, expected);
  endtask

  function logic [31:0] status_word(logic [2:0] state, logic [1:0] reason, bit outstanding);
    return {23'd0, outstanding, 2'd0, reason, 1'b0, state};
  endfunction

  // START of a channel on a PRN with no signal, words from the testbench
  function cmd_t cmd_blind(int chan, longint sample, int len, int pull, int track);
    cmd_t c = cmd_plain(GA_TRK_OP_START, chan, sample);
    real  doppler = random_doppler(4500.0);
    c.carr = carrier_word(IF_HZ + doppler);
    c.code = code_word(doppler);
    c.frac = rng.next() % c.code;
    c.g2 = g2_for_prn(chan % 32 + 1);
    c.len = len;
    c.pull = pull;
    c.track = track;
    return c;
  endfunction

  // Every channel from first to last started in the block at block_b, so the
  // first 1 ms integrations of all of them end in block_b + 8.
  task start_in_block(int first, int last, longint block_b);
    for (int c = first; c <= last; c++) cmd_issue(cmd_blind(c, block_b + rng.range(80, 1967), 0, 0, 1));
  endtask

  // Start of a block far enough ahead for a START issued now
  function longint block_ahead();
    return block_start_of(longint'(fe_next) + 2 * CMD_LEAD + 6144) + GA_TRK_BLOCK_SMP;
  endfunction

  // Code position since the start sample, U = EPOCH x 1023 x 2^32 + CHIP x
  // 2^32 + CODE_FRAC, of the last set read for a channel
  task snap_position(int chan, output longint unsigned position);
    logic [31:0] w0, w1, w2;
    reg_read(GA_TRK_R_MEAS + 14'(32 * chan), w0);
    reg_read(GA_TRK_R_MEAS + 14'(32 * chan + 4), w1);
    reg_read(GA_TRK_R_MEAS + 14'(32 * chan + 8), w2);
    position = longint'(w0) * 1023 * 64'h1_0000_0000 + longint'(w1[9:0]) * 64'h1_0000_0000 +
        longint'(w2);
  endtask

  task ints_drain();
    int chan, epoch;
    real ie, qe, ip, qp, il, ql;
    while (trk_model_int_pop(model, chan, epoch, ie, qe, ip, qp, il, ql) != 0);
  endtask

  // ---------------------------------------------------------------------------
  // trk_err_cmd: refusals at the write and by the loop engine
  // ---------------------------------------------------------------------------
  task cmd_fields(int chan);
    cmd_t c;
    bit err;
    int which;
    for (int i = 0; i < 14; i++) begin
      which = i % 7;
      c = cmd_plain(GA_TRK_OP_START, chan, lead_count());
      c.frac = 100;
      case (which)
        0: c.op = GA_TRK_OP_NONE;
        1: c.chan = rng.range(48, 63);
        2: c.len = rng.range(6, 7);
        3: c.bp = rng.range(20, 31);
        4: c.code = GA_TRK_CODE_MAX + 32'(rng.range(1, 1000));
        5: c.code = GA_TRK_CODE_MIN - 32'(rng.range(1, 1000));
        default: c.frac = c.code + 32'(rng.range(0, 10));
      endcase
      if (i >= 7 && which < 4) c.op = rng.range(0, 1) ? GA_TRK_OP_STOP : GA_TRK_OP_CONFIG;
      if (which == 0) c.op = GA_TRK_OP_NONE;
      cmd_stage(c);
      cmd_write(c.op, c.chan, err);
      check(err, $sformatf("CMD field case %0d (op %0d channel %0d) not refused", which, c.op, c.chan));
      cmd_err_expect($sformatf("CMD field case %0d", which), c.chan, 4'b0001);
    end

    // in range at both ends: these are taken and act
    c = cmd_plain(GA_TRK_OP_START, chan, lead_count());
    c.code = GA_TRK_CODE_MIN;
    c.frac = GA_TRK_CODE_MIN - 1;
    c.len = 5;
    c.bp = 19;
    cmd_issue(c);
    run_samples(c.sample + 3 * GA_TRK_BLOCK_SMP - longint'(fe_next));
    check_running("START at the field limits", chan);
    c = cmd_plain(GA_TRK_OP_STOP, chan, lead_count());
    cmd_issue(c);
    run_samples(c.sample + 3 * GA_TRK_BLOCK_SMP - longint'(fe_next));
    chan_expect("STOP after the START at the field limits", chan, 32'd0);
  endtask

  task test_err_cmd();
    cmd_t        c;
    bit          err;
    logic [31:0] value;
    longint      block_b;
    longint      s_wait;
    longint      s_stop;
    longint      s_config;
    longint      tic;
    int unsigned frac_wait;
    int unsigned frac_stop;
    int unsigned code_wait;
    int unsigned code_stop;
    int          chan_wait = 40;
    int          chan_stop = 41;
    int          chan_cfg = 5;
    int          pairs = 0;
    bit          busy_read = 1'b0;

    cycle_limit = 9_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    meas_all();

    // disabled
    c = cmd_blind(3, 4096, 0, 0, 1);
    cmd_stage(c);
    cmd_write(c.op, c.chan, err);
    check(err, "CMD with the bank disabled taken");
    cmd_err_expect("CMD while disabled", 3, 4'b0001);

    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);

    // fields out of range
    cmd_fields(44);

    // 40 channels whose integrations all end in the same blocks
    block_b = block_ahead();
    start_in_block(0, 39, block_b);
    run_samples(block_b + 2048 - longint'(fe_next));
    checkpoint("40 started");

    // START of a running channel, CONFIG of an idle one
    c = cmd_blind(7, lead_count(), 0, 0, 1);
    cmd_stage(c);
    cmd_write(c.op, c.chan, err);
    check(!err, "START of a running channel refused at the write");
    wait_cycles(250);
    cmd_err_expect("START of a running channel", 7, 4'b0100);
    c = cmd_plain(GA_TRK_OP_CONFIG, 46, lead_count());
    cmd_stage(c);
    cmd_write(c.op, c.chan, err);
    check(!err, "CONFIG of an idle channel refused at the write");
    wait_cycles(250);
    cmd_err_expect("CONFIG of an idle channel", 46, 4'b0100);

    // a second command while the first has not acted
    s_wait = lead_count() + SMP_PER_MS;
    c = cmd_blind(chan_wait, s_wait, 0, 0, 1);
    frac_wait = c.frac;
    code_wait = c.code;
    cmd_issue(c);
    s_stop = s_wait + rng.range(1, 500);
    c = cmd_blind(chan_stop, s_stop, 0, 0, 1);
    frac_stop = c.frac;
    code_stop = c.code;
    cmd_issue(c);
    s_config = lead_count() + SMP_PER_MS;
    c = cmd_plain(GA_TRK_OP_CONFIG, chan_cfg, s_config);
    c.len = 1;
    cmd_issue(c);
    tic = s_stop + rng.range(2000, 9000);
    tic_arm(tic, 0);
    wait_cycles(250);
    chan_expect("START not yet acted", chan_wait, status_word(GA_TRK_ST_WAIT, GA_TRK_RS_NONE, 1'b1));

    c = cmd_plain(GA_TRK_OP_CONFIG, chan_wait, lead_count());
    cmd_stage(c);
    cmd_write(c.op, c.chan, err);
    check(!err, "CONFIG after START refused at the write");
    wait_cycles(250);
    cmd_err_expect("CONFIG after START", chan_wait, 4'b0010);

    c = cmd_plain(GA_TRK_OP_STOP, chan_stop, lead_count());
    cmd_stage(c);
    cmd_write(c.op, c.chan, err);
    check(!err, "STOP after START refused at the write");
    wait_cycles(250);
    cmd_err_expect("STOP after START", chan_stop, 4'b0010);

    c = cmd_plain(GA_TRK_OP_STOP, chan_cfg, lead_count());
    cmd_stage(c);
    cmd_write(c.op, c.chan, err);
    wait_cycles(250);
    cmd_err_expect("STOP after CONFIG", chan_cfg, 4'b0010);

    // The outstanding check comes before the state check.
    c = cmd_blind(chan_cfg, lead_count(), 0, 0, 1);
    cmd_stage(c);
    cmd_write(c.op, c.chan, err);
    wait_cycles(250);
    cmd_err_expect("START after CONFIG", chan_cfg, 4'b0010);

    // the first commands act at their samples
    run_samples(tic + 2 * GA_TRK_BLOCK_SMP - longint'(fe_next));
    checkpoint("DR-T1 acted");
    chan_expect("START after the refused CONFIG", chan_wait,
                status_word(GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE, 1'b0));
    chan_expect("START after the refused STOP", chan_stop,
                status_word(GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE, 1'b0));
    check_eq("state report of the START after the refused CONFIG", rpt_last_state[chan_wait][55:53],
             GA_TRK_ST_PULL_IN);
    check_eq("state report of the START after the refused STOP", rpt_last_state[chan_stop][55:53],
             GA_TRK_ST_PULL_IN);
    begin
      longint unsigned position;
      check(set_model_written[chan_wait] && set_model_written[chan_stop],
            "no snapshot of the DR-T1 channels at the TIC");
      snap_position(chan_wait, position);
      check_eq("code position at the TIC from the START sample (after CONFIG)", position,
               longint'(frac_wait) + (tic - s_wait) * longint'(code_wait));
      snap_position(chan_stop, position);
      check_eq("code position at the TIC from the START sample (after STOP)", position,
               longint'(frac_stop) + (tic - s_stop) * longint'(code_stop));
    end
    run_samples(s_config + 3 * GA_TRK_BLOCK_SMP + 2 * SMP_PER_MS - longint'(fe_next));
    checkpoint("CONFIG acted");
    chan_expect("CONFIG after the refused STOP", chan_cfg,
                status_word(3'(trk_model_status(model, chan_cfg)), GA_TRK_RS_NONE, 1'b0));
    check_running("CONFIG after the refused STOP", chan_cfg);

    // CMD_BUSY: pairs of writes with no gap while the loop engine works
    // through the 40 integrations of one block. The STOPs are of idle
    // channels, so they change nothing.
    cmd_busy_ok = 1'b1;
    for (int round = 0; round < 3; round++) begin
      longint stop_at;
      longint ms_next = (longint'(fe_next) - block_b) / (8 * GA_TRK_BLOCK_SMP) + 1;
      wait_count(block_b + GA_TRK_BLOCK_SMP * (8 * ms_next + 1) + 2);
      rpt_drain();
      cmd_stage(cmd_plain(GA_TRK_OP_STOP, 44, lead_count()));
      apb_idle_max = 0;
      stop_at = cycle + 3000;
      while (cycle < stop_at) begin
        apb_write(GA_TRK_R_CMD, {18'd0, 6'd44, 6'd0, 2'(GA_TRK_OP_STOP)}, err);
        apb_write(GA_TRK_R_CMD, {18'd0, 6'd45, 6'd0, 2'(GA_TRK_OP_STOP)}, err);
        reg_read(GA_TRK_R_STATUS, value);
        if (value[2]) busy_read = 1'b1;
        pairs++;
      end
      apb_close();
      apb_idle_max = 3;
    end
    wait_cycles(CMD_TAKE_MAX + 50);
    cmd_busy_ok = 1'b0;
    note($sformatf("CMD_BUSY refusals %0d in %0d pairs", cmd_busy_seen, pairs));
    check(cmd_busy_seen > 0, "c_trk_cmd_busy: no CMD write met CMD_BUSY");
    check(busy_read, "c_trk_cmd_busy: STATUS.CMD_BUSY never read as set");
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq("CMD_ERR after CMD_BUSY refusals", value, trk_model_cmd_err(model));
    check(value[0], "CMD_ERR.REJECT not set by CMD_BUSY");
    reg_write(GA_TRK_R_CMD_ERR, 32'h0F);
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);

    // COEF SPACING and TIC_PERIOD out of range with the bank running: no
    // write and no error bit
    for (int i = 0; i < 12; i++) begin
      logic [13:0] addr;
      logic [31:0] old_value, new_value, word;
      if (i < 8) begin
        addr = GA_TRK_R_COEF + 14'(32 * rng.range(0, 3) + 12);
        reg_read(addr, old_value);
        word = old_value ^ (rng.next() & 32'h7100_FFFF);
        word[20:16] = i % 2 ? 5'(rng.range(17, 31)) : 5'(rng.range(0, 1));
      end else begin
        addr = GA_TRK_R_TIC_PERIOD;
        reg_read(addr, old_value);
        word = i == 8 ? 32'd1 : i == 9 ? 32'd2047 : 32'(rng.range(2, 2046));
      end
      apb_write(addr, word, err);
      check(err, $sformatf("write of 0x%08h to 0x%04h taken", word, addr));
      reg_read(addr, new_value);
      check_eq($sformatf("0x%04h after a refused write", addr), new_value, old_value);
    end
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq("CMD_ERR after refused COEF and TIC_PERIOD writes", value[3:0], 0);
    reg_read(GA_TRK_R_IRQ_STATUS, value);
    check(!value[GA_TRK_IRQ_CMDERR], "IRQ_STATUS.CMDERR set by a refused COEF or TIC_PERIOD write");

    // unmapped addresses with the bank running
    quiesce();
    regs_boundaries(1'b1);
    resume();
    run_ms(1.0);
  endtask

  // ---------------------------------------------------------------------------
  // trk_err_window: lateness at the edges of the windows
  // ---------------------------------------------------------------------------
  typedef enum {
    WIN_TIME,
    WIN_EITHER,
    WIN_LATE
  } window_e;

  function window_e window_of(longint sample, longint last);
    if (sample >= last + CMD_LEAD) return WIN_TIME;
    if (sample < last - CMD_LEAD) return WIN_LATE;
    return WIN_EITHER;
  endfunction

  int outcomes[3][2];

  // Issues c with its sample at offset from the last accepted sample (or
  // from the start of the block being filled) with the bus stopped, runs past
  // the sample and checks the outcome against the windows and the model.
  task window_case(string where, cmd_t c, int lo, int hi, bit from_block, longint offset);
    longint   last;
    longint   block_s;
    bit       err;
    bit       late;
    window_e  win;
    logic [31:0] value;

    wait_fill(lo, hi);
    bus_pause(last);
    block_s = block_start_of(last + 1);
    c.sample = (from_block ? block_s : last) + offset;
    cmd_stage(c);
    cmd_write(c.op, c.chan, err);
    bus_resume();
    check(!err, {where, ": refused at the write"});
    check_eq({where, ": last sample before the write"}, cmd_write_lc, last);
    win = window_of(c.sample, last);

    run_samples(c.sample + 3 * GA_TRK_BLOCK_SMP - longint'(fe_next));
    checkpoint(where);
    reg_read(GA_TRK_R_CMD_ERR, value);
    late = value[3] && value[13:8] == 6'(c.chan);
    note($sformatf("%s: channel %0d sample %0d from the last, window %s, %s", where, c.chan,
                   c.sample - last, win.name(), late ? "too late" : "in time"));
    outcomes[int'(win)][late]++;
    if (win == WIN_TIME) check(!late, {where, ": in time but judged too late"});
    if (win == WIN_LATE) check(late, {where, ": too late but not judged so"});

    if (late) begin
      cmd_err_expect(where, c.chan, 4'b1000);
      chan_expect(where, c.chan, status_word(
                  c.op == GA_TRK_OP_START ? GA_TRK_ST_IDLE : GA_TRK_ST_LOST, GA_TRK_RS_LATE, 1'b0));
      check_eq({where, " state report REASON"}, rpt_last_state[c.chan][57:56], GA_TRK_RS_LATE);
    end else if (c.op == GA_TRK_OP_START) begin
      check_running({where, " START acted"}, c.chan);
      check_eq({where, " state report STATE"}, rpt_last_state[c.chan][55:53], GA_TRK_ST_PULL_IN);
    end else if (c.op == GA_TRK_OP_STOP) begin
      chan_expect({where, " STOP acted"}, c.chan, 32'd0);
    end else begin
      check_running({where, " CONFIG acted"}, c.chan);
    end
    reg_write(GA_TRK_R_CMD_ERR, 32'h0F);
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);
  endtask

  // The channel is back in IDLE, from LOST by a STOP
  task window_idle(int chan);
    logic [31:0] value;
    reg_read(GA_TRK_R_CHAN_STS + 14'(4 * chan), value);
    if (value[2:0] != GA_TRK_ST_IDLE) begin
      cmd_issue(cmd_plain(GA_TRK_OP_STOP, chan, lead_count()));
      run_samples(3 * GA_TRK_BLOCK_SMP + CMD_LEAD + CMD_MARGIN);
    end
  endtask

  task window_channel(int chan, bit early);
    cmd_t start_c = cmd_blind(chan, 0, 0, 0, 1);
    cmd_t config_c = cmd_plain(GA_TRK_OP_CONFIG, chan, 0);
    cmd_t stop_c = cmd_plain(GA_TRK_OP_STOP, chan, 0);
    string tag = $sformatf("channel %0d", chan);
    config_c.len = 1;

    // Late in the block being filled, after the correlator has read the rows
    // of every channel for the previous block and long enough before its end
    // for the command to be taken.
    window_case({tag, " START at a + 4096"}, start_c, 1880, 1900, 1'b0, CMD_LEAD);
    window_case({tag, " CONFIG at a - 4097"}, config_c, 1880, 1900, 1'b0, -CMD_LEAD - 1);
    window_idle(chan);
    window_case({tag, " START at a - 4097"}, start_c, 1880, 1900, 1'b0, -CMD_LEAD - 1);
    window_case({tag, " START at the block start"}, start_c, 1880, 1900, 1'b1, 0);
    window_case({tag, " CONFIG before the block start"}, config_c, 1880, 1900, 1'b1, -1);
    window_idle(chan);
    window_case({tag, " START at a - 4096"}, start_c, 1880, 1900, 1'b0, -CMD_LEAD);
    window_case({tag, " START at a + 4095"}, start_c, 1880, 1900, 1'b0, CMD_LEAD - 1);
    window_case({tag, " STOP at a + 4096"}, stop_c, 1880, 1900, 1'b0, CMD_LEAD);

    // Just after a handover, with the channel's rows for the block handed
    // over already read (channel 0 only): a sample in that block is too late.
    if (early) begin
      window_case({tag, " START after the handover, in the block handed over"}, start_c, 8, 16,
                  1'b1, -GA_TRK_BLOCK_SMP + 100);
      window_case({tag, " START after the handover, at the block start"}, start_c, 8, 16, 1'b1, 0);
      window_case({tag, " CONFIG after the handover, before the block start"}, config_c, 8, 16,
                  1'b1, -1);
      window_idle(chan);
    end
  endtask

  task test_err_window();
    longint block_b;
    cycle_limit = 14_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    meas_all();
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);

    // 46 channels between the two under test keep every slot live
    block_b = block_ahead();
    start_in_block(1, GA_TRK_CHANNELS - 2, block_b);
    run_samples(block_b + 2048 - longint'(fe_next));
    checkpoint("46 started");

    window_channel(0, 1'b1);
    window_channel(GA_TRK_CHANNELS - 1, 1'b0);

    note($sformatf("outcomes in time / too late: window TIME %0d/%0d, EITHER %0d/%0d, LATE %0d/%0d",
                   outcomes[0][0], outcomes[0][1], outcomes[1][0], outcomes[1][1], outcomes[2][0],
                   outcomes[2][1]));
    check(outcomes[1][0] > 0, "c_trk_either_in_time: no command in the either window acted");
    check(outcomes[1][1] > 0, "c_trk_either_late: no command in the either window was too late");
  endtask

  // ---------------------------------------------------------------------------
  // trk_err_overrun: a fast bus with 48 channels, entries pending
  // ---------------------------------------------------------------------------
  task test_err_overrun();
    longint      block_b;
    longint      block_n;
    logic [31:0] value;
    int          held;
    int          done;
    bit          err;

    cycle_limit = 6_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    meas_all();

    // 16 prompt reports and 48 state reports fit the FIFO exactly
    reg_write(GA_TRK_R_RPT_EN_LO, 32'h0000_FFFF);
    reg_write(GA_TRK_R_RPT_EN_HI, 32'h0);
    reg_write(GA_TRK_R_IRQ_ENABLE, 32'h20);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);
    block_b = block_ahead();
    start_in_block(0, GA_TRK_CHANNELS - 1, block_b);
    run_samples(block_b + 10 * GA_TRK_BLOCK_SMP - longint'(fe_next));
    checkpoint("48 running");

    // Block n holds the second integration of every channel. The model holds
    // its entries, and the block after it comes in 2,048 cycles.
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
    wait_cycles(GA_TRK_BLOCK_SMP + 3000);
    fe_mode = FE_OFF;
    wait_cycles(QUIET_CYCLES);

    reg_read(GA_TRK_R_STATUS, value);
    check_eq("STATUS after the overrun", value[2:0], 3'b011);
    check(irq, "irq low with OVR set and enabled");

    // the RTL's progress through block n is its control row writes
    done = held_chan.size();
    words_hold = 1'b0;
    held = trk_model_overrun_cut(model, done);
    note($sformatf("overrun: %0d of %0d entries of the block processed", done, held));
    check(held >= 0, "the model saw no overrun");
    check(done < held, "c_trk_overrun_pending: no queue entry was pending at the overrun");
    words_pull();
    foreach (held_chan[i]) begin
      if (word_q[held_chan[i]].size() == 0)
        tb_error($sformatf("channel %0d NCO words at the overrun the model did not make",
                           held_chan[i]));
      else words_compare(held_chan[i], held_words[i]);
    end

    // reports: the processed integrations, then every channel LOST in order
    rpt_pull();
    check(rpt_expect.size() <= GA_TRK_FIFO_DEPTH, $sformatf(
          "%0d reports expected after the overrun", rpt_expect.size()));
    rpt_drain();
    rpt_pull();
    check_eq("reports left after the overrun", rpt_expect.size(), 0);
    rpt_expect.delete();
    for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
      chan_expect("after the overrun", c, status_word(GA_TRK_ST_LOST, GA_TRK_RS_OVERRUN, 1'b0));
      check_eq($sformatf("overrun state report of channel %0d", c), rpt_last_state[c][57:53],
               {GA_TRK_RS_OVERRUN, GA_TRK_ST_LOST});
    end
    words_pull();
    for (int c = 0; c < GA_TRK_CHANNELS; c++)
      check_eq($sformatf("channel %0d NCO words left after the overrun", c), word_q[c].size(), 0);
    reg_read(GA_TRK_R_IRQ_STATUS, value);
    check(value[GA_TRK_IRQ_OVR], "IRQ_STATUS.OVR not set by the overrun");

    // halted: commands refused, no sample taken
    cmd_stage(cmd_blind(3, lead_count(), 0, 0, 1));
    cmd_write(GA_TRK_OP_START, 3, err);
    check(err, "CMD taken while halted");
    cmd_err_expect("CMD while halted", 3, 4'b0001);
    fe_mode = FE_NOMINAL;
    wait_cycles(4 * GA_TRK_BLOCK_SMP + 400);
    fe_mode = FE_OFF;
    reg_read(GA_TRK_R_STATUS, value);
    check_eq("STATUS while halted with samples on the bus", value[2:0], 3'b011);

    // restart
    bank_enable(1'b0);
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);
    reg_write(GA_TRK_R_RPT_EN_LO, 32'hFFFF_FFFF);
    reg_write(GA_TRK_R_RPT_EN_HI, 32'h0000_FFFF);
    service_reports = 1'b1;
    service_sets = 1'b1;
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);
    for (int c = 0; c < GA_TRK_CHANNELS; c += 5) cmd_issue(cmd_blind(c, lead_count(), 0, 0, 1));
    tic_arm(lead_count() + 3000, 0);
    run_ms(3.0);
    checkpoint("restarted");
  endtask

  // ---------------------------------------------------------------------------
  // trk_err_fifo: full report FIFO, a channel LOST between TICs
  // ---------------------------------------------------------------------------
  task test_err_fifo();
    int            sig       [6];
    int            chans     [6];
    int            chan_weak = 30;
    int            chan_idle = 47;
    int            weak_at = -1;
    int            kept;
    longint        sample;
    logic   [31:0] value;
    coef_t         k;

    cycle_limit = 12_000_000;
    bring_up(-1);
    meas_all();

    // Set 3 fails the power test on every integration, so its channel goes
    // LOST after LOST_N integrations.
    k = coef_example(1);
    k.lost_n = 24;
    k.pwr_thr = 65535;
    coef_write(3, k);

    gen_begin(rng.next());
    for (int i = 0; i < 6; i++) begin
      chans[i] = 4 * i + rng.range(0, 3);
      sig[i] = add_signal(rng.range(1, 32), 45.0, random_doppler(4000.0), rng.uniform(0.0, 1023.0));
    end
    reg_write(GA_TRK_R_IRQ_ENABLE, 32'h3F);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(400);
    for (int i = 0; i < 6; i++)
      start_on_signal(chans[i], sig[i], lead_count(), random_doppler(40.0), rng.uniform(-0.1, 0.1),
                      0, 0, 0, 1, sample);
    cmd_issue(cmd_blind(chan_weak, lead_count(), 0, 3, 3));
    tic_arm(lead_count() + 2000, 3 * SMP_PER_MS + 11);
    run_ms(2.0);
    checkpoint("running");

    // no report read from here on, sets read as they come
    service_reports = 1'b0;
    run_ms(30.0);
    quiesce();

    rpt_pull();
    kept = rpt_expect.size();
    foreach (rpt_expect[i])
      if (rpt_expect[i][63:58] == 6'(chan_weak) && rpt_expect[i][55:53] == GA_TRK_ST_LOST &&
          weak_at < 0)
        weak_at = i;
    note($sformatf("%0d reports kept, the LOST report of channel %0d is number %0d", kept,
                   chan_weak, weak_at));
    check(kept > GA_TRK_FIFO_DEPTH, $sformatf("only %0d reports were made", kept));
    check(weak_at >= GA_TRK_FIFO_DEPTH,
          "c_trk_state_report_dropped: the LOST report was not dropped by the full FIFO");
    reg_read(GA_TRK_R_STATUS, value);
    check_eq("STATUS.RPT_COUNT with the FIFO full", value[14:8], GA_TRK_FIFO_DEPTH);
    drop_expect = kept - GA_TRK_FIFO_DEPTH;
    reg_read(GA_TRK_R_DROP_COUNT, value);
    check_eq("DROP_COUNT", value, drop_expect);
    reg_read(GA_TRK_R_IRQ_STATUS, value);
    check(value[GA_TRK_IRQ_OVF] && value[GA_TRK_IRQ_STATE], $sformatf(
          "IRQ_STATUS 0x%02h without OVF and STATE", value));
    chan_expect("channel gone LOST", chan_weak, status_word(GA_TRK_ST_LOST, GA_TRK_RS_WEAK, 1'b0));

    // the last set: the LOST channel and the idle ones unwritten, with state
    set_poll();
    check(sets_checked >= 5, $sformatf("only %0d sets were read", sets_checked));
    check(!set_model_written[chan_weak], "the LOST channel is in the written vector of the last set");
    check(!set_model_written[chan_idle], "an idle channel is in the written vector");
    for (int i = 0; i < 6; i++)
      check(set_model_written[chans[i]], $sformatf("running channel %0d not in the last set", chans[i]));
    for (int w = 0; w < WORDS; w++) begin
      logic [31:0] seen;
      reg_read(GA_TRK_R_MEAS + 14'(32 * chan_weak + 4 * w), seen);
      check_eq($sformatf("word %0d of the LOST channel", w), seen,
               w == 1 ? {13'd0, GA_TRK_ST_LOST, 16'd0} : 32'd0);
      reg_read(GA_TRK_R_MEAS + 14'(32 * chan_idle + 4 * w), seen);
      check_eq($sformatf("word %0d of an idle channel", w), seen, 0);
    end

    // the 64 reports that were kept
    while (rpt_expect.size() > GA_TRK_FIFO_DEPTH) void'(rpt_expect.pop_back());
    repeat (GA_TRK_FIFO_DEPTH) rpt_read_one();
    reg_write(GA_TRK_R_DROP_COUNT, 32'd0);
    drop_expect = 0;
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);
    service_reports = 1'b1;
    resume();
    run_ms(4.0);
    checkpoint("after the fill");
  endtask

  // ---------------------------------------------------------------------------
  // trk_err_sat: all-zero and saturated input, a bit edge inside 20 ms
  // ---------------------------------------------------------------------------
  int sat_count[GA_TRK_CHANNELS];
  real mag_max[GA_TRK_CHANNELS];
  real mag_min[GA_TRK_CHANNELS];
  int int_count[GA_TRK_CHANNELS];

  function void ints_scan();
    int chan, epoch;
    real sums[6];
    real mag;
    while (trk_model_int_pop(
        model, chan, epoch, sums[0], sums[1], sums[2], sums[3], sums[4], sums[5]
    ) != 0) begin
      if (chan < 0 || chan >= GA_TRK_CHANNELS) continue;
      int_count[chan]++;
      foreach (sums[i]) if (sums[i] >= 8388607.0 || sums[i] <= -8388608.0) sat_count[chan]++;
      mag = sums[2] * sums[2] + sums[3] * sums[3];
      if (int_count[chan] == 1 || mag > mag_max[chan]) mag_max[chan] = mag;
      if (int_count[chan] == 1 || mag < mag_min[chan]) mag_min[chan] = mag;
    end
  endfunction

  function void ints_reset();
    for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
      sat_count[c] = 0;
      int_count[c] = 0;
      mag_max[c] = 0.0;
      mag_min[c] = 0.0;
    end
  endfunction

  task test_err_sat();
    int     sig;
    int     bit_offset = rng.range(0, 19);
    real    code0 = rng.uniform(0.0, 1023.0);
    real    doppler = random_doppler(2000.0);
    real    code_chips, carr_cycles, doppler_now;
    longint sample;
    longint period0;
    longint edge0;
    int     bp_aligned;
    int     chan_aligned = 10;
    int     chan_skew = 11;
    int     chan_short = 12;
    cmd_t   c;

    cycle_limit = 16_000_000;
    bring_up(-1);
    meas_all();

    // all-zero bus: no signal, no noise, every sample is code 0 (+1, +1)
    gen_begin(rng.next());
    trk_sig_noise(gen, 0);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(400);
    ints_drain();
    ints_reset();
    c = cmd_plain(GA_TRK_OP_START, 0, lead_count());
    c.g2 = g2_for_prn(1);
    c.len = 5;
    c.pull = 2;
    c.track = 3;
    cmd_issue(c);
    for (int ch = 1; ch < 8; ch++) cmd_issue(cmd_blind(ch, lead_count(), ch < 4 ? 5 : 0, ch < 4 ? 2 : 0, ch < 4 ? 3 : 1));
    run_ms(42.0);
    checkpoint("all-zero input");
    ints_scan();
    for (int ch = 0; ch < 8; ch++) begin
      check(int_count[ch] >= 2, $sformatf("channel %0d made %0d integrations", ch, int_count[ch]));
      check_eq($sformatf("saturated sums of channel %0d with all-zero input", ch), sat_count[ch], 0);
    end
    quiesce();
    bank_enable(1'b0);
    resume();

    // Saturated input: one strong signal without noise, so every sample has
    // its magnitude bit set. Bit edges fall every 20 code periods from edge0.
    gen_begin(rng.next());
    trk_sig_noise(gen, 0);
    sig = trk_sig_add(gen, 9, 95.0, doppler, 0.0, code0, rng.uniform(0.0, 1.0), 1, bit_offset);
    edge0 = longint'($ceil(real'(bit_offset) + code0 / 1023.0));
    bank_enable(1'b1);
    run_samples(400);

    // Both 20 ms channels start on the same epoch. The aligned one ends its
    // integrations on bit edges, the skewed one 10 ms away from them.
    begin
      longint unsigned n_start;
      int unsigned frac, carr, code;
      int g2;
      longint first = lead_count();
      trk_sig_start(gen, sig, longint'(first - gen_base), 0.0, 0.0, n_start, frac, carr, code, g2);
      trk_sig_truth(gen, sig, n_start, code_chips, carr_cycles, doppler_now);
      period0 = longint'($floor(code_chips / 1023.0 + 1e-6));
      bp_aligned = int'(((edge0 - period0) % 20 + 20) % 20);
      note($sformatf("start at code period %0d, first bit edge at period %0d, bit phase %0d",
                     period0, edge0, bp_aligned));
      start_on_signal(chan_aligned, sig, first, 0.0, 0.0, 5, bp_aligned, 2, 3, sample);
      start_on_signal(chan_skew, sig, first, 0.0, 0.0, 5, (bp_aligned + 10) % 20, 2, 3, sample);
    end
    start_on_signal(chan_short, sig, lead_count(), 0.0, 0.0, 0, 0, 0, 1, sample);
    ints_drain();
    ints_reset();
    run_ms(150.0);
    checkpoint("saturated input");
    ints_scan();
    note($sformatf("integrations %0d, %0d, %0d; saturated sums %0d, %0d, %0d", int_count[chan_aligned],
                   int_count[chan_skew], int_count[chan_short], sat_count[chan_aligned],
                   sat_count[chan_skew], sat_count[chan_short]));
    note($sformatf("prompt power aligned %.3g to %.3g, skewed %.3g to %.3g", mag_min[chan_aligned],
                   mag_max[chan_aligned], mag_min[chan_skew], mag_max[chan_skew]));
    check(int_count[chan_aligned] >= 5 && int_count[chan_skew] >= 5,
          "too few 20 ms integrations");
    check(sat_count[chan_aligned] > 0, "c_trk_acc_saturated: no saturated sum with saturated input");
    check(mag_min[chan_skew] < 0.25 * mag_max[chan_aligned],
          "c_trk_bit_edge_inside: no skewed integration lost most of its sum at a bit edge");
  endtask

  // ---------------------------------------------------------------------------
  // trk_err_seq: 48 epochs and a TIC in one block, torn reads
  // ---------------------------------------------------------------------------
  task test_err_seq();
    int            sig_of  [GA_TRK_CHANNELS];
    real           doppler [GA_TRK_CHANNELS];
    longint        target  [GA_TRK_CHANNELS];
    longint        block_b;
    longint        tic;
    longint        sample;
    logic   [31:0] seq_before;
    logic   [31:0] seq_after;
    logic   [31:0] value;
    logic   [31:0] written_hi;
    int            odd_seen = 0;
    bit            even_seen = 1'b0;

    cycle_limit = 9_000_000;
    bring_up(-1);
    meas_all();
    gen_begin(rng.next());
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);

    // every START in block B, so every first epoch after it is in block B + 8
    block_b = block_ahead();
    tic = block_b + 8 * GA_TRK_BLOCK_SMP + rng.range(1000, 1967);
    for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
      target[c] = block_b + rng.range(80, 1967);
      doppler[c] = random_doppler(4500.0);
      sig_of[c] = -1;
    end
    for (int i = 0; i < 16; i++) begin
      int c = 3 * i;
      sig_of[c] = add_signal(c % 32 + 1, 45.0, doppler[c], code_phase_for(doppler[c], target[c]));
    end
    tic_arm(tic, SMP_PER_MS);
    reg_write(GA_TRK_R_LOAD, 32'd0);
    for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
      if (sig_of[c] >= 0) begin
        start_on_signal(c, sig_of[c], target[c] - 8, random_doppler(30.0), 0.0, 0, 0, 0, 1, sample);
        check(sample >= block_b && sample < block_b + 2048, $sformatf(
              "channel %0d start 0x%0h outside the block at 0x%0h", c, sample, block_b));
      end else start_blind(c, c % 32 + 1, doppler[c], target[c], 0, 0, 1);
    end

    // SEQ, every word of the window, SEQ, across the processing of the block
    run_samples(block_b + 8 * GA_TRK_BLOCK_SMP - longint'(fe_next));
    service_sets = 1'b0;
    wait_count(block_b + 9 * GA_TRK_BLOCK_SMP - 24);
    reg_read(GA_TRK_R_SEQ, seq_before);
    for (int c = 0; c < GA_TRK_CHANNELS; c++)
      for (int w = 0; w < WORDS; w++) reg_read(GA_TRK_R_MEAS + 14'(32 * c + 4 * w), value);
    reg_read(GA_TRK_R_SEQ, seq_after);
    note($sformatf("SEQ %0d before and %0d after a read of the window across the set", seq_before,
                   seq_after));
    check(!seq_before[0], "SEQ odd before the TIC block");
    check(seq_after != seq_before, "a read across the set saw SEQ unchanged");

    // SEQ steps to even only after channel 47's snapshot
    while (!even_seen && cycle < cycle_limit - 100000) begin
      reg_read(GA_TRK_R_SEQ, value);
      reg_read(GA_TRK_R_WRITTEN_HI, written_hi);
      if (value[0]) odd_seen++;
      else if (value != seq_before) begin
        even_seen = 1'b1;
        check_eq("SEQ after the set", value, seq_before + 2);
        check(written_hi[15], "SEQ even before channel 47's snapshot was written");
      end
    end
    check(odd_seen > 0, "c_trk_seq_odd: SEQ never read odd while the set was written");
    service_sets = 1'b1;
    set_poll();
    check_eq("sets read", sets_checked, 1);
    check_eq("written vector of the 48-epoch set", set_model_written, {48{1'b1}});

    // real time at the nominal rate
    run_ms(3.0);
    reg_read(GA_TRK_R_LOAD, value);
    note($sformatf("LOAD.BLOCK %0d LOAD.UPDATE %0d with every epoch and a TIC in one block",
                   value[15:0], value[23:16]));
    check(value[15:0] < 16'd8192, $sformatf("LOAD.BLOCK %0d not under 8,192", value[15:0]));
    check(value[23:16] <= 8'd128, $sformatf("LOAD.UPDATE %0d above 128", value[23:16]));
    check(value[15:0] >= 16'd6144, $sformatf("LOAD.BLOCK %0d below 48 slots of 128 words",
                                             value[15:0]));
    reg_read(GA_TRK_R_STATUS, value);
    check(!value[1], "bank halted at the nominal rate");
    checkpoint("48 epochs");
    check(sets_checked >= 3, $sformatf("only %0d sets were read", sets_checked));
  endtask

  // ---------------------------------------------------------------------------
  // trk_err_reset: reset alone in mid-traffic
  // ---------------------------------------------------------------------------
  task test_err_reset();
    longint        block_b;
    longint        sample;
    logic   [31:0] value;
    int            sig[16];
    int            pready_high = 0;
    int            irq_high = 0;
    int            samples_in_reset = 0;
    int            sample_i, sample_q;

    cycle_limit = 8_000_000;
    bring_up(-1);
    meas_all();
    gen_begin(rng.next());
    for (int i = 0; i < 16; i++)
      sig[i] = add_signal(i + 1, 45.0, random_doppler(4000.0), rng.uniform(0.0, 1023.0));
    reg_write(GA_TRK_R_IRQ_ENABLE, 32'h3F);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);
    block_b = block_ahead();
    for (int c = 0; c < GA_TRK_CHANNELS; c++)
      if (c < 16) start_on_signal(c, sig[c], lead_count(), random_doppler(40.0), 0.0, 0, 0, 0, 1, sample);
      else cmd_issue(cmd_blind(c, block_b + rng.range(0, 2047), 0, 0, 1));
    tic_arm(lead_count() + 5000, 2 * SMP_PER_MS);
    run_ms(4.0);
    checkpoint("48 running");

    // reports left in the FIFO, then reset in the middle of a block, off the
    // clock edge, with the bus still running
    service_reports = 1'b0;
    run_ms(1.0);
    reg_read(GA_TRK_R_STATUS, value);
    check(value[14:8] > 0, "no report pending at the reset");
    wait_fill(700, 900);
    apb_close();
    @(posedge clk);
    #(3.0);
    rst_n = 1'b0;
    mon_on = 1'b0;
    note($sformatf("reset with %0d reports pending", value[14:8]));

    // An access is held in its access phase and samples go on for 40 cycles.
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = GA_TRK_R_ID;
    drive_edge();
    penable = 1'b1;
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      if (pready) pready_high++;
      if (irq) irq_high++;
      if (fe_valid) samples_in_reset++;
    end
    check_eq("cycles with pready high in reset", pready_high, 0);
    check_eq("cycles with irq high in reset", irq_high, 0);
    check(samples_in_reset > 5, "no sample on the bus during reset");

    // fresh model and scoreboard for the block after reset
    fe_mode = FE_OFF;
    @(posedge clk);
    #(DRIVE_DELAY);
    psel = 1'b0;
    penable = 1'b0;
    trk_model_free(model);
    model = trk_model_new(1);
    bank_on = 1'b0;
    block0 = -1;
    block0_pending = 1'b0;
    last_count = -1;
    rpt_expect.delete();
    words_clear();
    set_model_seq = 0;
    set_model_written = 0;
    set_checked_seq = 0;
    drop_expect = 0;
    shadow.delete();
    irq_shadow = 6'd0;
    apb_open = 1'b0;

    // Release off the clock edge. The block leaves reset on the second edge
    // that sees rst_n high, and the cycle after that edge carries the setup
    // phase of a write and a sample.
    #(2.0);
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    #(DRIVE_DELAY);
    mon_on = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = GA_TRK_R_IRQ_ENABLE;
    pwdata = 32'h2A;
    trk_sig_next(gen, sample_i, sample_q);
    fe_valid <= 1'b1;
    fe_i     <= sample_i[1:0];
    fe_q     <= sample_q[1:0];
    fe_count <= fe_next;
    fe_next = fe_next + 48'd1;
    drive_edge();
    penable = 1'b1;
    @(negedge clk);
    check(pready, "the write in the first cycle after reset waited");
    check(!pslverr, "the write in the first cycle after reset gave pslverr");
    apb_open = 1'b1;
    shadow[GA_TRK_R_IRQ_ENABLE] = 32'h2A;
    apb_close();

    // every register reads its reset value
    regs_read_map();
    reg_read(GA_TRK_R_RPT_HI, value);
    check_eq("RPT_HI after reset", value, 0);
    reg_read(GA_TRK_R_LOAD, value);
    check_eq("LOAD after reset", value, 0);
    reg_read(GA_TRK_R_WRITTEN_HI, value);
    check_eq("WRITTEN_HI after reset", value, 0);
    for (int c = 0; c < GA_TRK_CHANNELS; c++)
      for (int w = 0; w < WORDS; w++) begin
        reg_read(GA_TRK_R_MEAS + 14'(32 * c + 4 * w), value);
        check_eq($sformatf("measurement word %0d of channel %0d after reset", w, c), value, 0);
      end
    check(!irq, "irq high after reset");

    // The bank runs again on RAM written before the reset. Block 0 starts
    // with the first sample after the enable.
    reg_write(GA_TRK_R_IRQ_ENABLE, 32'h3F);
    reg_write(GA_TRK_R_IF_WORD, carrier_word(IF_HZ));
    coef_examples();
    service_reports = 1'b1;
    fe_mode = FE_NOMINAL;
    wait_cycles(37);
    bank_enable(1'b1);
    run_samples(600);
    for (int c = 0; c < GA_TRK_CHANNELS; c++)
      if (c < 16) start_on_signal(c, sig[c], lead_count(), random_doppler(40.0), 0.0, 0, 0, 0, 1, sample);
      else cmd_issue(cmd_blind(c, lead_count() + rng.range(0, 2047), 0, 0, 1));
    tic_arm(lead_count() + 3000, 2 * SMP_PER_MS);
    run_ms(4.0);
    checkpoint("after reset");
  endtask

endclass
