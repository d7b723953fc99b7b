// =============================================================================
// tb_trk_tests.svh : tests of the tracking bank top level
// =============================================================================

class trk_tests extends trk_env;

  task run(string name);
    case (name)
      "trk_single": test_single();
      "trk_multi":  test_multi();
      "trk_edges":  test_edges();
      "trk_regs":   test_regs();
      "trk_late":   test_late();
      "trk_traffic": test_traffic();
      "trk_perf_pullin", "trk_perf_steady", "trk_perf_fxp", "trk_perf_dyn", "trk_perf_lost": run_perf(name);
      default:      fail_now({"unknown test ", name});
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Common bring-up
  // ---------------------------------------------------------------------------
  // Sample counts start at a random 47-bit base unless one is given.
  task bring_up(longint base);
    fe_next = base >= 0 ? base : {1'b0, 15'(rng.next()), rng.next()};
    reg_write(GA_TRK_R_IF_WORD, carrier_word(IF_HZ));
    coef_examples();
  endtask

  function real random_doppler(real span);
    return rng.uniform(-span, span);
  endfunction

  function real random_sign();
    return rng.range(0, 1) ? 1.0 : -1.0;
  endfunction

  // Signal with navigation bits at a random carrier phase and bit offset
  function int add_signal(int prn, real cn0, real doppler, real code_phase);
    real carr_phase = rng.uniform(0.0, 1.0);
    int  bit_offset = rng.range(0, 19);
    return trk_sig_add(gen, prn, cn0, doppler, 0.0, code_phase, carr_phase, 1, bit_offset);
  endfunction

  task channel_state(int chan, output int state);
    logic [31:0] value;
    reg_read(GA_TRK_R_CHAN_STS + 14'(4 * chan), value);
    state = int'(value[2:0]);
  endtask

  // ---------------------------------------------------------------------------
  // trk_single: one channel from START to TRACK
  // ---------------------------------------------------------------------------
  task test_single();
    int     chan = rng.range(0, GA_TRK_CHANNELS - 1);
    int     prn = rng.range(1, 32);
    real    doppler = random_doppler(3000.0);
    real    dopp_err = 100.0 * random_sign();
    real    code_err = 0.2 * random_sign();
    int     sig;
    int     state;
    longint start;
    bit     track_seen = 1'b0;
    real    ms = 0.0;
    real    code_phase;
    real    carr_phase;

    cycle_limit = 80_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    code_phase = rng.uniform(0.0, 1023.0);
    carr_phase = rng.uniform(0.0, 1.0);
    sig = trk_sig_add(gen, prn, 45.0, doppler, 0.0, code_phase, carr_phase, 1, rng.range(0, 19));
    note($sformatf(
         "channel %0d PRN %0d Doppler %.1f Hz, handover errors %.1f Hz %.2f chip",
         chan,
         prn,
         doppler,
         dopp_err,
         code_err
         ));

    meas_chans.delete();
    meas_chans.push_back(chan);
    meas_chans.push_back((chan + 1) % GA_TRK_CHANNELS);
    meas_chans.push_back(rng.range(0, GA_TRK_CHANNELS - 1));

    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(1000);
    tic_arm(longint'(fe_next) + 3 * SMP_PER_MS + rng.range(0, 2047), 10 * SMP_PER_MS);
    start_on_signal(chan, sig, lead_count(), dopp_err, code_err, 0, 0, 0, 1, start);
    note($sformatf("START at 0x%0h", start));

    while (!track_seen && ms < 900.0) begin
      run_ms(10.0);
      ms += 10.0;
      track_seen = (trk_model_status(model, chan) & 7) == GA_TRK_ST_TRACK;
    end
    check(track_seen, $sformatf("model channel %0d not in TRACK after %.0f ms", chan, ms));
    if (track_seen) note($sformatf("model in TRACK by %.0f ms", ms));

    run_ms(20.0);
    checkpoint("tracking");
    channel_state(chan, state);
    check_eq($sformatf("channel %0d state after lock", chan), state, GA_TRK_ST_TRACK);
    check(sets_checked >= 5, $sformatf("only %0d measurement sets were read", sets_checked));
    check(rpt_seen >= longint'(ms), $sformatf("only %0d reports were read", rpt_seen));
  endtask

  // ---------------------------------------------------------------------------
  // trk_multi: every channel to TRACK, then every epoch in one TIC block
  // ---------------------------------------------------------------------------
  // Channels 0 to 31 track PRNs 1 to 32. Channels 32 to 47 are second
  // channels on the signals of channels 0 to 15, with the spacings 12 and 4
  // of sets 2 and 3 in place of 16 and 8. The example sets are not tuned, so
  // the lock test is eased (COS_THR 100, pull-in LOCK_N 5) and every channel
  // reaches TRACK in about 200 ms instead of 600 ms. The loop gains are kept.
  localparam integer MULTI_SIGNALS  = 32;
  localparam integer MULTI_TRACK_MS = 400;

  task multi_sets();
    for (int s = 0; s < 4; s++) begin
      coef_t k = coef_example(s % 2);
      k.cos_thr = 100;
      if (s % 2 == 0) k.lock_n = 5;
      if (s >= 2) k.spacing = s == 2 ? 12 : 4;
      coef_write(s, k);
    end
  endtask

  task multi_start(int chan, int sig, longint min_count, real dopp_err, real code_err,
                   output longint sample);
    bit second = chan >= MULTI_SIGNALS;
    start_on_signal(chan, sig, min_count, dopp_err, code_err, 0, 0, second ? 2 : 0,
                    second ? 3 : 1, sample);
  endtask

  task test_multi();
    real    doppler [GA_TRK_CHANNELS];
    int     sig_of  [GA_TRK_CHANNELS];
    bit     reached [GA_TRK_CHANNELS];
    int     count;
    int     in_track;
    real    ms = 0.0;
    longint sample;
    longint block_b;
    longint tic;
    int     state;

    cycle_limit = 60_000_000;
    bring_up(-1);
    multi_sets();
    meas_all();

    // first phase: 32 signals at random code phases, every channel to TRACK
    gen_begin(rng.next());
    for (int c = 0; c < MULTI_SIGNALS; c++) begin
      doppler[c] = random_doppler(4500.0);
      sig_of[c] = add_signal(c + 1, rng.uniform(47.0, 51.0), doppler[c], rng.uniform(0.0, 1023.0));
    end
    for (int c = MULTI_SIGNALS; c < GA_TRK_CHANNELS; c++) sig_of[c] = sig_of[c-MULTI_SIGNALS];

    bank_enable(1'b1);
    fe_mode = FE_BURST;
    run_samples(500);
    tic_arm(longint'(fe_next) + SMP_PER_MS + rng.range(0, 4095), 20 * SMP_PER_MS);
    for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
      multi_start(c, sig_of[c], lead_count(), random_doppler(50.0), rng.uniform(-0.15, 0.15),
                  sample);
      reached[c] = 1'b0;
    end
    run_ms(14.0);
    checkpoint("all running");

    count = 0;
    while (count < GA_TRK_CHANNELS && ms < MULTI_TRACK_MS) begin
      run_ms(10.0);
      ms += 10.0;
      count = 0;
      for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
        if ((trk_model_status(model, c) & 7) == GA_TRK_ST_TRACK) reached[c] = 1'b1;
        count += int'(reached[c]);
      end
    end
    note($sformatf("%0d of %0d channels reached TRACK in the model by %.0f ms", count,
                   GA_TRK_CHANNELS, ms));
    checkpoint("tracking");
    in_track = 0;
    for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
      channel_state(c, state);
      check(reached[c], $sformatf("channel %0d never reached TRACK", c));
      in_track += int'(state == GA_TRK_ST_TRACK);
    end
    note($sformatf("%0d channels in TRACK at the checkpoint", in_track));

    // every channel stopped
    for (int c = 0; c < GA_TRK_CHANNELS; c++)
      cmd_issue(cmd_plain(GA_TRK_OP_STOP, c, lead_count() + rng.range(0, 4095)));
    run_ms(2.0);
    checkpoint("all stopped");
    for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
      channel_state(c, state);
      check_eq($sformatf("channel %0d state after STOP", c), state, GA_TRK_ST_IDLE);
    end

    // second phase: all 48 starts in block B, so all first integrations end
    // in block B + 8 (16,368 = 8 x 2,048 - 16), where the TIC is placed
    quiesce();
    gen_begin(rng.next());
    block_b = block0 + 2048 * ((longint'(fe_next) + 6144 + 2 * CMD_LEAD - block0) / 2048 + 1);
    tic = block_b + 8 * 2048 + rng.range(64, 1967);
    note($sformatf("second phase: starts in block at 0x%0h, TIC at 0x%0h", block_b, tic));
    begin
      longint target[GA_TRK_CHANNELS];
      for (int c = 0; c < MULTI_SIGNALS; c++) begin
        target[c]  = block_b + rng.range(80, 1967);
        doppler[c] = random_doppler(4500.0);
        sig_of[c]  = add_signal(c + 1, 45.0, doppler[c], code_phase_for(doppler[c], target[c]));
      end
      for (int c = MULTI_SIGNALS; c < GA_TRK_CHANNELS; c++) begin
        target[c] = target[c-MULTI_SIGNALS];
        sig_of[c] = sig_of[c-MULTI_SIGNALS];
      end
      tic_arm(tic, SMP_PER_MS);
      resume();
      fe_mode = FE_NOMINAL;
      for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
        multi_start(c, sig_of[c], target[c] - 8, random_doppler(30.0), 0.0, sample);
        check(sample >= block_b && sample < block_b + 2048, $sformatf(
              "channel %0d start 0x%0h outside the block at 0x%0h", c, sample, block_b));
      end
    end
    run_ms(6.0);
    checkpoint("second phase");
    check(sets_checked >= 6, $sformatf("only %0d measurement sets were read", sets_checked));
  endtask

  // ---------------------------------------------------------------------------
  // trk_edges: lanes, block ends, TIC on an epoch, CONFIG, STOP and restart
  // ---------------------------------------------------------------------------
  task test_edges();
    longint base = 64'h0000_FFFF_FFFF - 40000 - rng.range(0, 4095);
    longint t_first;
    longint t_last;
    longint t_tic;
    longint sample;
    int     sig                                                    [5];
    real    doppler                                                [5];
    int     prn                                                    [5];
    int     state;
    cmd_t   c;
    int     chan_a = 0;
    int     chan_b = GA_TRK_CHANNELS - 1;
    int     chan_tic = 10;
    int     chan_cfg = 20;
    int     chan_stop = 30;

    cycle_limit = 20_000_000;
    bring_up(base);
    meas_all();

    // Block 0 starts at the base because the bank is enabled before the
    // first sample, so every block start is known in advance.
    t_first = base + 6 * 2048;
    t_last  = base + 7 * 2048 + 2047;
    t_tic   = base + 9 * 2048 + 7;
    for (int i = 0; i < 5; i++) prn[i] = 3 + 6 * i;
    doppler[0] = 1200.0;
    doppler[1] = -2300.0;
    doppler[2] = 0.0;
    doppler[3] = random_doppler(3000.0);
    doppler[4] = random_doppler(3000.0);

    gen_begin(rng.next());
    sig[0] = trk_sig_add(gen, prn[0], 46.0, doppler[0], 0.0, code_phase_for(doppler[0], t_first),
                         0.0, 1, 3);
    sig[1] = trk_sig_add(gen, prn[1], 46.0, doppler[1], 0.0, code_phase_for(doppler[1], t_last),
                         0.0, 1, 11);
    sig[2] = trk_sig_add(gen, prn[2], 46.0, 0.0, 0.0, code_phase_for(0.0, t_tic), 0.0, 0, 0);
    sig[3] = trk_sig_add(gen, prn[3], 46.0, doppler[3], 0.0, rng.uniform(0.0, 1023.0), 0.3, 1, 7);
    sig[4] = trk_sig_add(gen, prn[4], 46.0, doppler[4], 0.0, rng.uniform(0.0, 1023.0), 0.6, 1, 0);

    bank_enable(1'b1);
    fe_mode = FE_RANDOM;
    fe_duty = 22;
    run_samples(64);
    check_eq("block 0 start", block0, base);

    // epoch in lane 0 at a block start, epoch in lane 15 at a block end
    start_on_signal(chan_a, sig[0], t_first - 4, 20.0, 0.0, 0, 0, 0, 1, sample);
    check_eq("first-lane start sample", sample, t_first);
    start_on_signal(chan_b, sig[1], t_last - 4, -20.0, 0.0, 0, 0, 0, 1, sample);
    check_eq("last-lane start sample", sample, t_last);

    // A START with the nominal code word and fraction 0 has an epoch exactly
    // 16,368 samples later, where the TIC is placed.
    c = cmd_plain(GA_TRK_OP_START, chan_tic, t_tic);
    c.carr = carrier_word(IF_HZ);
    c.code = GA_TRK_CODE_NOM;
    c.frac = 0;
    c.g2 = g2_for_prn(prn[2]);
    cmd_issue(c);
    tic_arm(t_tic + SMP_PER_MS, 0);

    // CONFIG channel and STOP channel
    start_on_signal(chan_cfg, sig[3], lead_count(), 40.0, 0.1, 0, 0, 0, 1, sample);
    start_on_signal(chan_stop, sig[4], lead_count(), -60.0, -0.1, 0, 0, 0, 1, sample);

    run_ms(4.0);
    checkpoint("starts and TIC");
    check(sets_checked >= 1, "the TIC on an epoch gave no set");

    // The set read above is the model's only one. Its words show whether the
    // TIC really fell on the epoch (EPOCH 1, CHIP 0).
    check(set_model_written[chan_tic], "no snapshot of the channel with the TIC on its epoch");
    check_eq("EPOCH of the snapshot on the epoch", trk_model_set_word(model, chan_tic, 0), 1);
    check_eq("CHIP of the snapshot on the epoch", trk_model_set_word(model, chan_tic, 1) & 32'h3FF,
             0);

    // 1 ms to 5 ms
    c = cmd_plain(GA_TRK_OP_CONFIG, chan_cfg, lead_count());
    c.len = 3;
    c.bp = 0;
    cmd_issue(c);
    run_ms(12.0);

    // STOP, then a restart of the same channel
    cmd_issue(cmd_plain(GA_TRK_OP_STOP, chan_stop, lead_count() + 2047));
    run_ms(2.0);
    channel_state(chan_stop, state);
    check_eq("stopped channel state", state, GA_TRK_ST_IDLE);
    start_on_signal(chan_stop, sig[4], lead_count(), 25.0, 0.05, 0, 0, 0, 1, sample);

    // 5 ms to 20 ms with a bit phase and the 20 ms sets, periodic TIC
    c = cmd_plain(GA_TRK_OP_CONFIG, chan_cfg, lead_count());
    c.len = 5;
    c.bp = rng.range(1, 19);
    c.pull = 2;
    c.track = 3;
    cmd_issue(c);
    tic_arm(lead_count() + 777, 3 * SMP_PER_MS + 5);
    run_ms(10.0);
    checkpoint("after CONFIG");

    // The pull-in set is rewritten with a new spacing at a quiet point, because
    // the model has run ahead of the DUT by up to a block while samples flow.
    begin
      coef_t k = coef_example(0);
      k.spacing = 12;
      quiesce();
      coef_write(0, k);
      resume();
    end
    run_ms(45.0);
    channel_state(chan_stop, state);
    check(state == GA_TRK_ST_PULL_IN || state == GA_TRK_ST_TRACK, $sformatf(
          "restarted channel in state %0d", state));
    check(sets_checked >= 8, $sformatf("only %0d measurement sets were read", sets_checked));
  endtask

  // ---------------------------------------------------------------------------
  // trk_regs: register map, refused writes and a full report FIFO
  // ---------------------------------------------------------------------------
  logic [31:0] shadow[logic [13:0]];
  logic [5:0] irq_shadow = 6'd0;

  // Kinds of address for the random traffic
  typedef enum {
    K_UNMAPPED,
    K_CONST,
    K_RW,
    K_W1C,
    K_CLEAR,
    K_CMD,
    K_DYNAMIC
  } kind_e;

  function kind_e addr_kind(logic [13:0] addr, output logic [31:0] mask, output logic [31:0] reset);
    mask  = 32'hFFFF_FFFF;
    reset = 32'd0;
    if (addr[1:0] != 2'b00) return K_UNMAPPED;
    if (addr >= GA_TRK_R_COEF && addr < 14'h180) begin
      case (addr[4:2])
        3: mask = 32'h711F_FFFF;
        4: mask = 32'h3FFF_FFFF;
        5: mask = 32'hFFFF_FF1F;
        6: mask = 32'h0000_FFFF;
        7: mask = 32'd0;
        default: ;
      endcase
      return K_RW;
    end
    if (addr >= GA_TRK_R_CHAN_STS && addr < 14'h2C0) return K_DYNAMIC;
    if (addr >= GA_TRK_R_MEAS && addr < 14'h1600) return K_DYNAMIC;
    case (addr)
      GA_TRK_R_ID: begin
        reset = trk_sw_id();
        return K_CONST;
      end
      GA_TRK_R_CTRL: begin
        mask = 32'h1;
        return K_RW;
      end
      GA_TRK_R_IF_WORD, GA_TRK_R_TIC_LO, GA_TRK_R_TIC_PERIOD, GA_TRK_R_CMD_SMP_LO,
          GA_TRK_R_CMD_CARR, GA_TRK_R_CMD_FRAC:
      return K_RW;
      GA_TRK_R_TIC_HI, GA_TRK_R_CMD_SMP_HI: begin
        mask = 32'hFFFF;
        return K_RW;
      end
      GA_TRK_R_CMD_CODE: begin
        reset = GA_TRK_CODE_NOM;
        return K_RW;
      end
      GA_TRK_R_CMD_PARAM: begin
        mask = 32'h331F_73FF;
        return K_RW;
      end
      GA_TRK_R_IRQ_ENABLE: begin
        mask = 32'h3F;
        return K_RW;
      end
      GA_TRK_R_RPT_EN_LO: begin
        reset = 32'hFFFF_FFFF;
        return K_RW;
      end
      GA_TRK_R_RPT_EN_HI: begin
        mask  = 32'hFFFF;
        reset = 32'hFFFF;
        return K_RW;
      end
      GA_TRK_R_IRQ_STATUS, GA_TRK_R_CMD_ERR: return K_W1C;
      GA_TRK_R_DROP_COUNT, GA_TRK_R_LOAD: return K_CLEAR;
      GA_TRK_R_CMD: return K_CMD;
      GA_TRK_R_STATUS, GA_TRK_R_SEQ, GA_TRK_R_RPT_LO, GA_TRK_R_RPT_HI, GA_TRK_R_WRITTEN_LO,
          GA_TRK_R_WRITTEN_HI:
      return K_DYNAMIC;
      default: return K_UNMAPPED;
    endcase
  endfunction

  function logic [13:0] random_mapped();
    int pick = rng.range(0, 9);
    case (pick)
      0: return GA_TRK_R_COEF + 14'(4 * rng.range(0, 31));
      1: return GA_TRK_R_CHAN_STS + 14'(4 * rng.range(0, 47));
      2: return GA_TRK_R_MEAS + 14'(4 * rng.range(0, 383));
      3: return GA_TRK_R_CMD_SMP_LO + 14'(4 * rng.range(0, 6));
      default: return 14'(4 * rng.range(0, 18));
    endcase
  endfunction

  function logic [13:0] random_unmapped();
    int pick = rng.range(0, 5);
    case (pick)
      0: return random_mapped() | 14'(rng.range(1, 3));
      1: return 14'h04C + 14'(4 * rng.range(0, 12));
      2: return 14'h09C + 14'(4 * rng.range(0, 24));
      3: return 14'h180 + 14'(4 * rng.range(0, 31));
      4: return 14'h2C0 + 14'(4 * rng.range(0, 847));
      default: return 14'h1600 + 14'(4 * rng.range(0, 2687));
    endcase
  endfunction

  // Expected value of a read of an address the testbench can predict with the
  // bank disabled and no report or set made.
  function logic [31:0] expect_quiet(logic [13:0] addr);
    logic [31:0] mask, reset;
    kind_e kind = addr_kind(addr, mask, reset);
    case (kind)
      K_CONST: return reset;
      K_RW: return shadow.exists(addr) ? shadow[addr] : reset;
      K_W1C: return addr == GA_TRK_R_CMD_ERR ? trk_model_cmd_err(model) : {26'd0, irq_shadow};
      K_DYNAMIC: return addr == GA_TRK_R_STATUS ? {31'd0, bank_on} : 32'd0;
      default: return 32'd0;
    endcase
  endfunction

  // One random access with the bank disabled
  task regs_random_access();
    logic [13:0] addr;
    logic [31:0] data, seen, mask, reset, want;
    bit err;
    kind_e kind;

    addr = rng.range(0, 9) < 7 ? random_mapped() : random_unmapped();
    if (addr == GA_TRK_R_CTRL) addr = GA_TRK_R_IF_WORD;
    kind = addr_kind(addr, mask, reset);

    if (rng.range(0, 1)) begin
      data = rng.next();
      if (addr >= GA_TRK_R_COEF && addr < 14'h180 && addr[4:2] == 3'd3)
        data[20:16] = 5'(rng.range(0, 20));
      if (addr == GA_TRK_R_TIC_PERIOD)
        data = rng.range(0, 2) == 0 ? 32'd0 : rng.range(0, 1) ? 32'(rng.range(1, 2047)) : data;
      apb_write(addr, data, err);
      case (kind)
        K_UNMAPPED: check(err, $sformatf("write to unmapped 0x%04h without pslverr", addr));
        K_RW: begin
          bit refuse = 1'b0;
          if (addr >= GA_TRK_R_COEF && addr < 14'h180 && addr[4:2] == 3'd3)
            refuse = data[20:16] < 2 || data[20:16] > 16;
          if (addr == GA_TRK_R_TIC_PERIOD) refuse = data >= 1 && data <= 2047;
          check_eq($sformatf("pslverr of a write of 0x%08h to 0x%04h", data, addr), err, refuse);
          if (!refuse) shadow[addr] = data & mask;
        end
        K_W1C: begin
          check(!err, $sformatf("W1C write to 0x%04h gave pslverr", addr));
          if (addr == GA_TRK_R_IRQ_STATUS) irq_shadow &= ~data[5:0];
        end
        K_CMD: begin
          check(err, "CMD write with the bank disabled taken");
          irq_shadow[GA_TRK_IRQ_CMDERR] = 1'b1;
        end
        default: check(!err, $sformatf("write to 0x%04h gave pslverr", addr));
      endcase
    end else begin
      apb_read(addr, seen, err);
      check_eq($sformatf("pslverr of a read of 0x%04h", addr), err, kind == K_UNMAPPED);
      want = expect_quiet(addr);
      check_eq($sformatf("read of 0x%04h", addr), seen, want);
    end

    // irq is a level of IRQ_STATUS and IRQ_ENABLE
    apb_close();
    @(negedge clk);
    want = expect_quiet(GA_TRK_R_IRQ_ENABLE);
    check_eq("irq", irq, |(irq_shadow & want[5:0]));
  endtask

  // Reads of the register map, compared with reset values and the shadow
  task regs_read_map();
    logic [31:0] seen;
    logic [13:0] addr;
    for (int a = 0; a < 19; a++) begin
      addr = 14'(4 * a);
      reg_read(addr, seen);
      check_eq($sformatf("value of 0x%04h", addr), seen, expect_quiet(addr));
    end
    for (int a = 0; a < 7; a++) begin
      addr = GA_TRK_R_CMD_SMP_LO + 14'(4 * a);
      reg_read(addr, seen);
      check_eq($sformatf("value of 0x%04h", addr), seen, expect_quiet(addr));
    end
    for (int a = 0; a < 32; a++) begin
      addr = GA_TRK_R_COEF + 14'(4 * a);
      reg_read(addr, seen);
      check_eq($sformatf("value of 0x%04h", addr), seen, expect_quiet(addr));
    end
    for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
      addr = GA_TRK_R_CHAN_STS + 14'(4 * c);
      reg_read(addr, seen);
      check_eq($sformatf("reset value of CHAN_STATUS %0d", c), seen, 0);
    end
    for (int i = 0; i < 64; i++) begin
      addr = GA_TRK_R_MEAS + 14'(4 * rng.range(0, 383));
      reg_read(addr, seen);
      check_eq($sformatf("reset value of 0x%04h", addr), seen, 0);
    end
  endtask

  // CMD field checks with the bank enabled. The refusal rules are applied
  // here as well as in the model.
  task regs_cmd_fields(int chan);
    cmd_t c;
    bit err;
    logic [31:0] value;
    int which;
    for (int i = 0; i < 12; i++) begin
      which = i % 6;
      c = cmd_plain(GA_TRK_OP_START, chan, lead_count());
      c.code = GA_TRK_CODE_NOM;
      c.frac = 100;
      case (which)
        0: c.op = GA_TRK_OP_NONE;
        1: c.chan = rng.range(48, 63);
        2: c.len = rng.range(6, 7);
        3: c.bp = rng.range(20, 31);
        4:
        c.code = rng.range(0, 1) ? GA_TRK_CODE_MAX + 32'(rng.range(1, 1000)) :
            GA_TRK_CODE_MIN - 32'(rng.range(1, 1000));
        default: c.frac = c.code + 32'(rng.range(0, 10));
      endcase
      cmd_stage(c);
      note($sformatf(
           "CMD field case %0d: op %0d channel %0d len %0d bp %0d code 0x%08h frac 0x%08h",
           which,
           c.op,
           c.chan,
           c.len,
           c.bp,
           c.code,
           c.frac
           ));
      cmd_write(c.op, c.chan, err);
      check(err, $sformatf("CMD field case %0d not refused", which));
      reg_read(GA_TRK_R_CMD_ERR, value);
      check_eq("CMD_ERR after a refused CMD", value, trk_model_cmd_err(model));
      check(value[0], "CMD_ERR.REJECT not set");
      reg_write(GA_TRK_R_CMD_ERR, 32'h0F);
      reg_read(GA_TRK_R_CMD_ERR, value);
      check_eq("CMD_ERR after W1C", value, trk_model_cmd_err(model));
    end

    // limits that are taken: code word at both ends, fraction just below it
    c = cmd_plain(GA_TRK_OP_START, chan, lead_count());
    c.code = GA_TRK_CODE_MAX;
    c.frac = GA_TRK_CODE_MAX - 1;
    c.carr = carrier_word(IF_HZ);
    c.g2 = g2_for_prn(7);
    c.len = 5;
    c.bp = 19;
    cmd_issue(c);
    wait_cycles(300);
    cmd_issue(cmd_plain(GA_TRK_OP_STOP, chan, lead_count()));
    wait_cycles(300);

    // refused by the loop engine: OUTSTANDING, then STATE
    c = cmd_plain(GA_TRK_OP_CONFIG, chan, lead_count());
    cmd_issue(c);
    wait_cycles(300);
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq("CMD_ERR after a second command of the channel", value, trk_model_cmd_err(model));
    reg_write(GA_TRK_R_CMD_ERR, 32'h0F);
  endtask

  // Unmapped words at the edges of every mapped range, then the last word of
  // each range. With the bank running the caller holds it quiet, so the
  // model's channel state is the DUT's.
  task regs_boundaries(bit running);
    logic [13:0] edge_addr[12] = '{
        14'h04C,
        14'h07C,
        14'h09C,
        14'h0FC,
        14'h180,
        14'h1FC,
        14'h2C0,
        14'h0FFC,
        14'h1600,
        14'h3FFC,
        14'h17E,
        14'h15FE
    };
    logic [13:0] last_addr[3] = '{14'h17C, 14'h2BC, 14'h15FC};
    logic [31:0] seen, want, mask, reset;
    bit err;

    foreach (edge_addr[i]) begin
      check(addr_kind(edge_addr[i], mask, reset) == K_UNMAPPED, $sformatf(
            "0x%04h is not unmapped in the testbench's map", edge_addr[i]));
      apb_write(edge_addr[i], rng.next() | 32'h1, err);
      check(err, $sformatf("write to unmapped 0x%04h without pslverr", edge_addr[i]));
      apb_read(edge_addr[i], seen, err);
      check(err, $sformatf("read of unmapped 0x%04h without pslverr", edge_addr[i]));
      check_eq($sformatf("read of unmapped 0x%04h", edge_addr[i]), seen, 0);
    end

    foreach (last_addr[i]) begin
      if (last_addr[i] == 14'h2BC)
        want = running ? trk_model_status(model, GA_TRK_CHANNELS - 1) : 32'd0;
      else if (last_addr[i] == 14'h15FC)
        want = running ? trk_model_set_word(model, GA_TRK_CHANNELS - 1, WORDS - 1) : 32'd0;
      else want = expect_quiet(last_addr[i]);
      apb_read(last_addr[i], seen, err);
      check(!err, $sformatf("read of 0x%04h gave pslverr", last_addr[i]));
      check_eq($sformatf("last word of its range 0x%04h", last_addr[i]), seen, want);
    end
    if (!running) begin
      apb_read(GA_TRK_R_LOAD, seen, err);
      check(!err, "read of LOAD gave pslverr");
      check_eq("LOAD with the bank never enabled", seen, 0);
    end
    apb_close();
  endtask

  task test_regs();
    int            sig         [8];
    int            chans       [8];
    longint        sample;
    logic   [31:0] value;
    logic   [31:0] en_lo;
    logic   [15:0] en_hi;
    logic   [31:0] mask;
    logic   [31:0] reset;
    int            kept;
    int            enabled = 0;

    cycle_limit = 16_000_000;
    meas_all();
    fe_next = {1'b0, 15'(rng.next()), rng.next()};
    gen_begin(rng.next());
    fe_mode = FE_NOMINAL;

    // reset values, then random traffic with the bank disabled
    regs_read_map();
    repeat (700) regs_random_access();
    regs_boundaries(1'b0);
    regs_read_map();

    // clean set-up for the running part
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);
    reg_write(GA_TRK_R_CMD_ERR, 32'h0F);
    reg_write(GA_TRK_R_DROP_COUNT, 32'd0);
    reg_write(GA_TRK_R_TIC_PERIOD, 32'd0);
    reg_write(GA_TRK_R_IRQ_ENABLE, 32'h3F);
    reg_write(GA_TRK_R_IF_WORD, carrier_word(IF_HZ));
    coef_examples();
    irq_shadow = 6'd0;
    fe_mode = FE_OFF;
    wait_cycles(20);

    // Eight channels, random report enables with at least five of them set
    for (int i = 0; i < 8; i++) begin
      chans[i] = 6 * i + rng.range(0, 5);
      sig[i] = add_signal(rng.range(1, 32), 44.0, random_doppler(4000.0), rng.uniform(0.0, 1023.0));
    end
    en_lo = rng.next();
    en_hi = 16'(rng.next());
    for (int i = 0; i < 5; i++) begin
      if (chans[i] < 32) en_lo[chans[i]] = 1'b1;
      else en_hi[chans[i]-32] = 1'b1;
    end
    reg_write(GA_TRK_R_RPT_EN_LO, en_lo);
    reg_write(GA_TRK_R_RPT_EN_HI, {16'd0, en_hi});
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(300);
    for (int i = 0; i < 8; i++)
      start_on_signal(chans[i], sig[i], lead_count(), random_doppler(40.0), rng.uniform(-0.1, 0.1),
                      0, 0, 0, 1, sample);
    tic_arm(lead_count() + 5000, 4 * SMP_PER_MS);
    regs_cmd_fields(chans[0]);
    run_ms(3.0);
    checkpoint("before the fill");

    // The FIFO is left to fill while random traffic goes on. Reports are
    // made from here on with no pop until the quiet point.
    service_reports = 1'b0;
    service_sets = 1'b0;
    begin
      longint target = longint'(fe_next) + 22 * SMP_PER_MS;
      while (longint'(fe_next) < target) begin
        logic [13:0] addr;
        bit err;
        int pick = rng.range(0, 9);
        if (pick < 5) begin
          addr = rng.range(0, 3) == 0 ? random_unmapped() : random_mapped();
          if (addr == GA_TRK_R_RPT_HI) addr = GA_TRK_R_RPT_LO;
          apb_read(addr, value, err);
          check_eq($sformatf("pslverr of a read of 0x%04h", addr), err, addr_kind(addr, mask, reset
                   ) == K_UNMAPPED);
        end else if (pick < 7) begin
          addr  = GA_TRK_R_COEF + 14'(64 + 4 * rng.range(0, 15));
          value = rng.next();
          if (addr[4:2] == 3'd3) value[20:16] = 5'(rng.range(0, 20));
          apb_write(addr, value, err);
        end else if (pick == 7) begin
          apb_write(GA_TRK_R_TIC_PERIOD, 32'(rng.range(1, 2047)), err);
          check(err, "TIC_PERIOD below 2,048 taken");
        end else if (pick == 8) begin
          apb_write(random_unmapped(), rng.next(), err);
          check(err, "write to an unmapped address taken");
        end else begin
          apb_write(GA_TRK_R_LOAD, rng.next(), err);
        end
        wait_cycles(rng.range(100, 3000));
      end
    end

    // quiet point: the first 64 kept reports are in the FIFO
    quiesce();
    rpt_pull();
    kept = rpt_expect.size();
    note($sformatf("%0d reports kept by RPT_EN during the fill", kept));
    check(kept > 64, $sformatf("the fill made only %0d reports", kept));
    reg_read(GA_TRK_R_STATUS, value);
    check_eq("STATUS with the FIFO full", value[14:8], kept > 64 ? 64 : kept);
    drop_expect = kept > 64 ? kept - 64 : 0;
    reg_read(GA_TRK_R_DROP_COUNT, value);
    check_eq("DROP_COUNT after the fill", value, drop_expect);
    reg_read(GA_TRK_R_IRQ_STATUS, value);
    check(value[GA_TRK_IRQ_OVF] && value[GA_TRK_IRQ_RPT], $sformatf(
          "IRQ_STATUS 0x%02h without RPT and OVF", value));
    check(irq, "irq low with OVF set and enabled");
    while (rpt_expect.size() > 64) void'(rpt_expect.pop_back());
    repeat (64) rpt_read_one();
    reg_read(GA_TRK_R_STATUS, value);
    check_eq("STATUS.RPT_COUNT after reading the FIFO", value[14:8], 0);
    reg_write(GA_TRK_R_DROP_COUNT, 32'd0);
    drop_expect = 0;
    reg_read(GA_TRK_R_DROP_COUNT, value);
    check_eq("DROP_COUNT after a write", value, 0);
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);
    reg_read(GA_TRK_R_IRQ_STATUS, value);
    check_eq("IRQ_STATUS after W1C with the bank quiet", value, 0);
    check(!irq, "irq high with IRQ_STATUS clear");
    service_reports = 1'b1;
    service_sets = 1'b1;
    resume();

    // back to normal reading
    run_ms(4.0);
    checkpoint("after the fill");
    quiesce();
    regs_boundaries(1'b1);
    resume();
    for (int i = 0; i < 8; i++) cmd_issue(cmd_plain(GA_TRK_OP_STOP, chans[i], lead_count()));
    run_ms(1.0);
    bank_enable(1'b0);
    reg_read(GA_TRK_R_STATUS, value);
    check_eq("STATUS after disable", value[2:0], 0);
  endtask

  // ---------------------------------------------------------------------------
  // trk_late: CONFIG and START too late, STOP of a LOST channel
  // ---------------------------------------------------------------------------
  // A sample count well before the last sample sent, so it is too late at any
  // CMD write that follows
  function longint late_count();
    return longint'(fe_next) - 1 - CMD_LEAD - CMD_MARGIN - rng.range(0, SMP_PER_MS);
  endfunction

  task cmd_issue_late(cmd_t c);
    bit err;
    cmd_stage(c);
    cmd_write(c.op, c.chan, err);
    check(!err, $sformatf("late command %0d of channel %0d refused at the write", c.op, c.chan));
    check(cmd_write_lc >= 0 && c.sample < cmd_write_lc - CMD_LEAD, $sformatf(
          "command of channel %0d at 0x%0h is not too late (last sample 0x%0h)",
          c.chan,
          c.sample,
          cmd_write_lc
          ));
  endtask

  task check_chan(string where, int chan, logic [31:0] expected);
    logic [31:0] value;
    reg_read(GA_TRK_R_CHAN_STS + 14'(4 * chan), value);
    check_eq($sformatf("%s CHAN_STATUS %0d", where, chan), value, expected);
    check_eq($sformatf("%s CHAN_STATUS %0d against the model", where, chan), value,
             trk_model_status(model, chan));
  endtask

  task check_running(string where, int chan);
    logic [31:0] value;
    reg_read(GA_TRK_R_CHAN_STS + 14'(4 * chan), value);
    check(value[2:0] == GA_TRK_ST_PULL_IN || value[2:0] == GA_TRK_ST_TRACK, $sformatf(
          "%s channel %0d in state %0d, not running", where, chan, value[2:0]));
  endtask

  // CMD_ERR holds LATE for the channel, then is cleared
  task check_late_error(string where, int chan);
    logic [31:0] value;
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq({where, " CMD_ERR against the model"}, value, trk_model_cmd_err(model));
    check_eq({where, " CMD_ERR"}, value, {18'd0, 6'(chan), 8'h08});
    reg_read(GA_TRK_R_IRQ_STATUS, value);
    check(value[GA_TRK_IRQ_STATE] && value[GA_TRK_IRQ_CMDERR], $sformatf(
          "%s IRQ_STATUS 0x%02h without STATE and CMDERR", where, value));
    reg_write(GA_TRK_R_CMD_ERR, 32'h0F);
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq({where, " CMD_ERR after W1C"}, value, trk_model_cmd_err(model));
  endtask

  // The newest state report read for the channel, and how many were read
  task check_state_report(string where, int chan, int count_before, logic [2:0] state,
                          logic [1:0] reason);
    longint unsigned r = rpt_last_state[chan];
    check_eq({where, " state reports read"}, rpt_state_count[chan], count_before + 1);
    check_eq({where, " state report STATE"}, r[55:53], state);
    check_eq({where, " state report REASON"}, r[57:56], reason);
    check_eq({where, " state report IP, QP and EPOCH"}, r[50:0], 0);
  endtask

  task test_late();
    int            chan_late = rng.range(0, GA_TRK_CHANNELS - 1);
    int            chan_run = (chan_late + rng.range(1, GA_TRK_CHANNELS - 1)) % GA_TRK_CHANNELS;
    int            sig_late;
    int            sig_run;
    int            reports;
    longint        sample;
    logic   [31:0] value;
    cmd_t          c;

    cycle_limit = 4_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    sig_late = add_signal(rng.range(1, 16), 45.0, random_doppler(3000.0), rng.uniform(0.0, 1023.0));
    sig_run = add_signal(rng.range(17, 32), 45.0, random_doppler(3000.0), rng.uniform(0.0, 1023.0));
    note($sformatf("late channel %0d, running channel %0d", chan_late, chan_run));

    // two channels started in time
    reg_write(GA_TRK_R_IRQ_ENABLE, 32'h3F);
    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(1000);
    start_on_signal(chan_late, sig_late, lead_count(), random_doppler(40.0), rng.uniform(-0.1, 0.1),
                    0, 0, 0, 1, sample);
    start_on_signal(chan_run, sig_run, lead_count(), random_doppler(40.0), rng.uniform(-0.1, 0.1),
                    0, 0, 0, 1, sample);
    run_ms(2.0);
    checkpoint("running");
    check_eq("state before the late CONFIG", trk_model_status(model, chan_late) & 7,
             GA_TRK_ST_PULL_IN);
    check_running("before the late CONFIG", chan_late);
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);

    // CONFIG too late
    reports = rpt_state_count[chan_late];
    c = cmd_plain(GA_TRK_OP_CONFIG, chan_late, late_count());
    c.len = 1;
    cmd_issue_late(c);
    run_ms(1.0);
    checkpoint("late CONFIG");
    check_chan("late CONFIG", chan_late, {26'd0, GA_TRK_RS_LATE, 1'b0, GA_TRK_ST_LOST});
    check_late_error("late CONFIG", chan_late);
    check_state_report("late CONFIG", chan_late, reports, GA_TRK_ST_LOST, GA_TRK_RS_LATE);
    check_running("after the late CONFIG", chan_run);

    // STOP of the LOST channel, with the bus stopped so the state report
    // keeps its place among the other channel's reports
    quiesce();
    reports = rpt_state_count[chan_late];
    cmd_issue(cmd_plain(GA_TRK_OP_STOP, chan_late, lead_count()));
    wait_cycles(250);
    check_chan("STOP of LOST", chan_late, 32'd0);
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq("STOP of LOST CMD_ERR bits", value[3:0], 0);
    check_eq("STOP of LOST CMD_ERR against the model", value, trk_model_cmd_err(model));
    rpt_drain();
    check_state_report("STOP of LOST", chan_late, reports, GA_TRK_ST_IDLE, GA_TRK_RS_NONE);
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);
    resume();

    // START too late
    reports = rpt_state_count[chan_late];
    c = cmd_plain(GA_TRK_OP_START, chan_late, late_count());
    c.carr = carrier_word(IF_HZ + random_doppler(3000.0));
    c.code = GA_TRK_CODE_NOM;
    c.frac = rng.next() % c.code;
    c.g2 = g2_for_prn(rng.range(1, 32));
    cmd_issue_late(c);
    run_ms(1.0);
    checkpoint("late START");
    check_chan("late START", chan_late, {26'd0, GA_TRK_RS_LATE, 1'b0, GA_TRK_ST_IDLE});
    check_late_error("late START", chan_late);
    check_state_report("late START", chan_late, reports, GA_TRK_ST_IDLE, GA_TRK_RS_LATE);
    check_running("after the late START", chan_run);
    run_ms(2.0);
  endtask

  `include "tb_trk_tests_traffic.svh"
  `include "tb_trk_tests_perf.svh"

endclass
