// =============================================================================
// tb_trk_tests_traffic.svh : register writes while the channels run
// =============================================================================

  // ---------------------------------------------------------------------------
  // Checked windows
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer WINDOW_BEFORE_MIN = 4096;
  localparam integer WINDOW_BEFORE_MAX = 6143;
  localparam integer WINDOW_AFTER      = 3 * 2048 + 512;
  // verilog_format: on

  int windows_checked = 0;
  int windows_ambiguous = 0;
  int window_tried = 0;

  // The model is saved at a quiet point. Until window_end the DUT's NCO words
  // are collected instead of compared, and no report or set is read.
  task window_begin(string where);
    checkpoint(where);
    trk_model_save(model);
    word_hold = 1'b1;
    service_reports = 1'b0;
    service_sets = 1'b0;
  endtask

  // The write under test is the next IF_WORD, RPT_EN, COEF or TIC_HI write.
  task timed_write(logic [13:0] addr, logic [31:0] data);
    trk_model_mark(model);
    reg_write(addr, data);
  endtask

  // Hands the DUT's reports, channel states and set to the model, which
  // replays every placement of the write that the datasheet allows.
  task window_end(string what);
    logic [31:0] value, lo, hi, seq;
    int tried, matched;

    quiesce();
    reg_read(GA_TRK_R_STATUS, value);
    check(value[14:8] < 7'd64, $sformatf("%s: %0d reports in the FIFO, some may be dropped", what,
                                         value[14:8]));
    repeat (int'(value[14:8])) begin
      reg_read(GA_TRK_R_RPT_LO, lo);
      reg_read(GA_TRK_R_RPT_HI, hi);
      trk_model_seen_report(model, {hi, lo});
      rpt_seen++;
    end
    for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
      reg_read(GA_TRK_R_CHAN_STS + 14'(4 * c), value);
      trk_model_seen_status(model, c, value);
    end
    reg_read(GA_TRK_R_CMD_ERR, value);
    trk_model_seen_status(model, -1, value);

    reg_read(GA_TRK_R_SEQ, seq);
    check(!seq[0], $sformatf("%s: SEQ %0d odd with the bank quiet", what, seq));
    reg_read(GA_TRK_R_WRITTEN_LO, lo);
    reg_read(GA_TRK_R_WRITTEN_HI, hi);
    trk_model_seen_set(model, seq, {hi, lo});
    if (seq != set_checked_seq) begin
      for (int c = 0; c < GA_TRK_CHANNELS; c++)
        for (int w = 0; w < WORDS; w++) begin
          reg_read(GA_TRK_R_MEAS + 14'(32 * c + 4 * w), value);
          trk_model_seen_set_word(model, c, w, value);
        end
    end

    void'(trk_model_resolve(model, tried, matched));
    check(matched > 0, {what, ": ", trk_model_timing_note(model)});
    note({what, ": ", trk_model_timing_note(model)});
    windows_checked++;
    window_tried = tried;
    if (tried > 1) windows_ambiguous++;
    if (seq != set_checked_seq) begin
      set_checked_seq = seq;
      set_model_seq = seq;
      sets_checked++;
    end

    word_hold = 1'b0;
    service_reports = 1'b1;
    service_sets = 1'b1;
    resume();
  endtask

  task window_lead();
    run_samples(rng.range(WINDOW_BEFORE_MIN, WINDOW_BEFORE_MAX));
  endtask

  task window_tail();
    run_samples(WINDOW_AFTER);
  endtask

  // ---------------------------------------------------------------------------
  // trk_traffic: IF_WORD, COEF, RPT_EN and TIC written while 48 channels run
  // ---------------------------------------------------------------------------
  // Channels 0 to 31 track PRNs 1 to 32 and channels 32 to 47 the signals of
  // channels 0 to 15 again, all on sets 0 and 1, so sets 2 and 3 are free.
  task test_traffic();
    int            sig    [GA_TRK_CHANNELS];
    longint        sample;
    longint        tic;
    longint        block_end;
    logic   [31:0] enables;
    coef_t         k;
    cmd_t          c;

    cycle_limit = 30_000_000;
    bring_up(-1);
    meas_all();

    gen_begin(rng.next());
    for (int i = 0; i < MULTI_SIGNALS; i++)
      sig[i] = add_signal(i + 1, rng.uniform(45.0, 49.0), random_doppler(4500.0),
                          rng.uniform(0.0, 1023.0));
    for (int i = MULTI_SIGNALS; i < GA_TRK_CHANNELS; i++) sig[i] = sig[i-MULTI_SIGNALS];

    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(500);
    for (int i = 0; i < GA_TRK_CHANNELS; i++)
      start_on_signal(i, sig[i], lead_count(), random_doppler(50.0), rng.uniform(-0.15, 0.15),
                      0, 0, 0, 1, sample);
    run_ms(5.0);

    // IF_WORD moved by 3 kHz and back, which moves every code word's aiding
    window_begin("before IF_WORD");
    window_lead();
    timed_write(GA_TRK_R_IF_WORD, carrier_word(IF_HZ + 3000.0));
    window_tail();
    window_end("IF_WORD moved");
    run_ms(1.0);
    window_begin("before IF_WORD back");
    window_lead();
    timed_write(GA_TRK_R_IF_WORD, carrier_word(IF_HZ));
    window_tail();
    window_end("IF_WORD back");

    // K1 and K2 of the pull-in set, in use by every channel in PULL_IN
    k = coef_example(0);
    k.k1 = k.k1 * 3 / 4;
    k.k2 = k.k2 * 3 / 4;
    window_begin("before COEF");
    window_lead();
    timed_write(GA_TRK_R_COEF + 14'd0, coef_word(k, 0));
    window_tail();
    window_end("COEF set 0 word 0");
    run_ms(1.0);

    // COS_THR and LOCK_N of the pull-in set, so that channels enter TRACK
    k = coef_example(0);
    k.cos_thr = 100;
    k.lock_n = 5;
    window_begin("before COEF word 5");
    window_lead();
    timed_write(GA_TRK_R_COEF + 14'd20, coef_word(k, 5));
    window_tail();
    window_end("COEF set 0 word 5");

    // Report enables of eight channels cleared for 2 ms, then set again
    enables = 32'hFFFF_FFFF;
    for (int i = 0; i < 8; i++) enables[4*i+1] = 1'b0;
    window_begin("before RPT_EN clear");
    window_lead();
    timed_write(GA_TRK_R_RPT_EN_LO, enables);
    window_tail();
    window_end("RPT_EN cleared");
    run_ms(2.0);
    window_begin("before RPT_EN set");
    window_lead();
    timed_write(GA_TRK_R_RPT_EN_LO, 32'hFFFF_FFFF);
    window_tail();
    window_end("RPT_EN set");

    // Set 3 rewritten while no channel uses it, then channels 0 to 7 moved
    // to it for both states by CONFIG at a sample count
    k = coef_example(1);
    k.spacing = 6;
    k.d1 = k.d1 / 2;
    coef_write(3, k);
    for (int i = 0; i < 8; i++) begin
      c = cmd_plain(GA_TRK_OP_CONFIG, i, lead_count() + rng.range(0, 2047));
      c.pull = 3;
      c.track = 3;
      cmd_issue(c);
    end
    run_ms(4.0);
    checkpoint("after CONFIG to set 3");

    // TIC armed while an earlier one is pending, one shot then periodic
    tic_arm(longint'(fe_next) + 6 * 2048, 0);
    window_begin("before TIC");
    window_lead();
    tic = longint'(fe_next) + 3000;
    reg_write(GA_TRK_R_TIC_LO, tic[31:0]);
    timed_write(GA_TRK_R_TIC_HI, {16'd0, tic[47:32]});
    window_tail();
    window_end("TIC over a pending TIC");
    tic_arm(longint'(fe_next) + 5000, 2 * 2048 + 7);
    run_ms(1.0);
    window_begin("before periodic TIC");
    window_lead();
    tic = longint'(fe_next) + 2500;
    reg_write(GA_TRK_R_TIC_LO, tic[31:0]);
    timed_write(GA_TRK_R_TIC_HI, {16'd0, tic[47:32]});
    window_tail();
    window_end("periodic TIC re-armed");
    run_ms(1.0);

    // TIC_HI written on the last sample of the block that holds the pending
    // TIC, where that block may check either TIC
    window_begin("before TIC at a block end");
    run_samples(rng.range(0, 500));
    block_end = block0 + 2048 * ((longint'(fe_next) - block0) / 2048 + 2) - 1;
    tic_arm(block_end - rng.range(100, 1900), 0);
    tic = block_end + 2500;
    reg_write(GA_TRK_R_TIC_LO, tic[31:0]);
    apb_close();
    while (longint'(fe_next) <= block_end) @(negedge clk);
    apb_idle_max = 0;
    timed_write(GA_TRK_R_TIC_HI, {16'd0, tic[47:32]});
    apb_idle_max = 3;
    window_tail();
    window_end("TIC at a block end");
    check_eq("placements of the TIC_HI write at a block end", window_tried, 2);
    run_ms(1.0);

    check(windows_checked == 9, $sformatf("only %0d windows were checked", windows_checked));
    note($sformatf("%0d windows, %0d with more than one placement", windows_checked,
                   windows_ambiguous));
  endtask
