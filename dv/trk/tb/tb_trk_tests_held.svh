// =============================================================================
// tb_trk_tests_held.svh : slots held at the interlock while their channel changes
// =============================================================================

// Control row reads of one channel, its command start and its fall out of
// the live set, by the names of the unit ports, sampled in the middle of the
// cycle
int     slot_chan = -1;
bit     slot_on = 1'b0;
longint slot_req[3];
longint slot_gnt[3];
int     slot_refused = 0;
longint slot_start = -1;
longint slot_fall = -1;
bit     slot_live_last = 1'b0;

always @(negedge clk) begin
  int row;
  if (mon_on && slot_on && slot_chan >= 0) begin
    if (u_dut.u_loop.u_ctl.corr_ctl_req &&
        int'(u_dut.u_loop.u_ctl.corr_ctl_addr[7:2]) == slot_chan) begin
      row = int'(u_dut.u_loop.u_ctl.corr_ctl_addr[1:0]);
      if (row < 3 && slot_req[row] < 0) slot_req[row] = cycle;
      if (row < 3 && slot_gnt[row] < 0 && u_dut.u_loop.u_ctl.loop_ctl_gnt) slot_gnt[row] = cycle;
      if (row == 0 && slot_gnt[0] < 0 && !u_dut.u_loop.u_ctl.loop_ctl_gnt) slot_refused++;
    end
    if (u_dut.u_loop.u_seq.cmd_start && int'(u_dut.u_loop.u_seq.regs_cmd_chan) == slot_chan &&
        slot_start < 0)
      slot_start = cycle;
    if (slot_live_last && !u_dut.u_loop.loop_live[slot_chan] && slot_fall < 0) slot_fall = cycle;
  end
  slot_live_last = slot_chan >= 0 && u_dut.u_loop.loop_live[slot_chan];
end

class trk_tests_held extends trk_tests_gap;

  task run(string name);
    case (name)
      "trk_gap_held_cmd": test_gap_held_cmd();
      "trk_gap_held_tic": test_gap_held_tic();
      default:            super.run(name);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Common set-up
  // ---------------------------------------------------------------------------
  // Channels 0 to chan start on one sample with the nominal code word and
  // fraction 0, on set 3 (LOST_N 3, PWR_THR 65,535), so each goes LOST
  // (WEAK) at its third epoch. That epoch is aimed at lane 7 of the last word
  // of block n, so the code loop can move it a few samples either way. Block
  // n keeps the correlator busy for several thousand cycles, and block n + 1
  // comes at one sample per cycle but its last sample, which waits until
  // block n is done. The slots before chan then have nothing to read, and
  // slot chan of block n + 1 asks for its rows while the loop engine still
  // updates the third integration of chan.
  // verilog_format: off
  localparam integer HELD_EPOCH  = 2039;
  localparam integer HELD_LOST_N = 3;
  localparam integer HELD_POLL   = 20000;
  // verilog_format: on

  real held_doppler;
  int  held_prn;
  int  held_sig = -1;

  task held_sets();
    coef_t k = coef_example(1);
    k.lost_n = HELD_LOST_N;
    k.pwr_thr = 65535;
    coef_write(3, k);
  endtask

  // Returns the start of block n and the sample of the first STARTs
  task held_start_all(string tag, int chan, output longint bn, output longint s0);
    cmd_t c;

    bank_enable(1'b1);
    fe_mode = FE_NOMINAL;
    run_samples(600);
    bn = block_ahead() + 24 * GA_TRK_BLOCK_SMP;
    s0 = bn + HELD_EPOCH - HELD_LOST_N * SMP_PER_MS;
    held_doppler = random_doppler(3000.0);
    held_prn = rng.range(1, 32);
    if (held_sig >= 0) trk_sig_off(gen, held_sig);
    held_sig = add_signal(held_prn, 45.0, held_doppler, code_phase_for(held_doppler, s0));
    for (int i = 0; i <= chan; i++) begin
      c = cmd_plain(GA_TRK_OP_START, i, s0);
      c.carr = carrier_word(IF_HZ + held_doppler);
      c.g2 = g2_for_prn(held_prn);
      c.pull = 3;
      c.track = 3;
      cmd_issue(c);
    end
    wait_count(s0 + (HELD_LOST_N - 1) * SMP_PER_MS + 2 * GA_TRK_BLOCK_SMP);
    chan_expect({tag, " before block n"}, chan, status_word(GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE,
                                                            1'b0));
  endtask

  function void held_watch(int chan);
    slot_chan = chan;
    slot_on = 1'b0;
    slot_req = '{-1, -1, -1};
    slot_gnt = '{-1, -1, -1};
    slot_refused = 0;
    slot_start = -1;
    slot_fall = -1;
  endfunction

  task held_wait_idle(string tag);
    int waited = 0;
    @(negedge clk);
    while (u_dut.corr_busy && waited < HELD_POLL) begin
      @(negedge clk);
      waited++;
    end
    #(DRIVE_DELAY);
    if (u_dut.corr_busy) fail_now({tag, ": the correlator stayed busy"});
  endtask

  // Returns the cycle of the handover of block n + 1, with the bus stopped
  task held_release(string tag, longint bn, output longint hand);
    int ho_prev;
    int waited = 0;

    wait_count(bn + GA_TRK_BLOCK_SMP);
    drive_to(bn + 2 * GA_TRK_BLOCK_SMP - 1);
    check(u_dut.corr_busy, {tag, ": block n done before block n + 1 was complete"});
    held_wait_idle(tag);
    ho_prev = handovers;
    slot_on = 1'b1;
    drive_to(bn + 2 * GA_TRK_BLOCK_SMP);
    while (handovers == ho_prev && waited < HELD_POLL) begin
      @(negedge clk);
      waited++;
    end
    #(DRIVE_DELAY);
    if (handovers == ho_prev) fail_now({tag, ": block n + 1 was never handed over"});
    hand = handover_at;
  endtask

  function string held_rows(longint from);
    return $sformatf(
        "row 0 asked at %0d, rows granted at %0d %0d %0d, %0d cycles refused, LOST at %0d",
        slot_req[0] < 0 ? -1 : slot_req[0] - from,
        slot_gnt[0] < 0 ? -1 : slot_gnt[0] - from,
        slot_gnt[1] < 0 ? -1 : slot_gnt[1] - from,
        slot_gnt[2] < 0 ? -1 : slot_gnt[2] - from,
        slot_refused,
        slot_fall < 0 ? -1 : slot_fall - from
    );
  endfunction

  function void held_check_held(string tag);
    check(slot_req[0] >= 0 && slot_refused > 0 && slot_fall >= 0 && slot_req[0] < slot_fall,
          {tag, ": the slot was not held at the interlock until its channel went LOST (",
           held_rows(slot_req[0]), ")"});
  endfunction

  // ---------------------------------------------------------------------------
  // trk_gap_held_cmd: a START taken around the control row reads of a held slot
  // ---------------------------------------------------------------------------
  // Channels 0 to 30 go LOST in block n, and slot 30 of block n + 1 is held.
  // A START of channel 30 with its sample in block n + 1, 2.5 kHz above the
  // first START, is written at H + d, where H is the handover of block n + 1,
  // and no sample follows until it has been taken. The sample lies in the
  // window of interface 5.5 in which the START is in time or too late. The
  // model is saved before block n and replays the START before and after
  // block n + 1, and one of the two must match every NCO word, report,
  // CHAN_STATUS and CMD_ERR of the DUT. A slot that reads the old row 0 and
  // the START's rows 1 and 2 runs the START on the old words and matches
  // neither.
  //
  // The first placement, well after the slot, gives the cycle L at which
  // channel 30 leaves the live set, which is when the held slot is let go.
  // The sweep puts the write at L + k. A START written before L is started
  // by the loop engine at L, one written at L + j at L + j + 1, so the start
  // meets L, L + 1 and L + 2, the cycles in which a slot let go at L would
  // read its three rows, and the cycles after them. A last placement has its
  // sample in block n + 2 and is in time, as a check of the comparison with
  // a START on its own words. +held_d=D runs one placement at H + D.
  // verilog_format: off
  localparam integer HELD_CMD_CHAN  = 30;
  localparam integer HELD_CMD_OFF   = 1439;
  localparam integer HELD_CALIBRATE = 150;
  localparam int     HELD_K[12]     = '{-40, -20, -12, -6, -3, -2, -1, 0, 1, 2, 4, 12};
  // verilog_format: on

  int held_in_time = 0;
  int held_late = 0;
  int held_pending = 0;
  int held_at[4] = '{0, 0, 0, 0};

  // CMD write of the staged START with its access phase in cycle at
  task held_write(string tag, longint at, int chan);
    apb_close();
    if (cycle >= at - 1) fail_now($sformatf("%s: cycle %0d of the write has passed", tag, at));
    while (cycle < at - 1) drive_edge();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = GA_TRK_R_CMD;
    pwdata = {18'd0, 6'(chan), 6'd0, 2'(GA_TRK_OP_START)};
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

  task held_take(string tag, int chan, longint after);
    int waited = 0;
    apb_close();
    while (!(cmd_take_at >= after && cmd_take_chan == chan) && waited < HELD_POLL) begin
      @(negedge clk);
      waited++;
    end
    #(DRIVE_DELAY);
    if (cmd_take_at < after) fail_now({tag, ": the START was never taken"});
  endtask

  // The reports go to the model with a count of the prompt reports that show
  // chan running, then the rest of the window is handed over.
  task held_window_end(string tag, int chan, output int prompts);
    logic [31:0] value, lo, hi;
    longint unsigned r;

    prompts = 0;
    fe_mode = FE_OFF;
    wait_cycles(QUIET_CYCLES);
    reg_read(GA_TRK_R_STATUS, value);
    check(value[14:8] < 7'd64, $sformatf("%s: %0d reports in the FIFO, some may be dropped", tag,
                                         value[14:8]));
    repeat (int'(value[14:8])) begin
      reg_read(GA_TRK_R_RPT_LO, lo);
      reg_read(GA_TRK_R_RPT_HI, hi);
      r = {hi, lo};
      trk_model_seen_report(model, r);
      rpt_seen++;
      if (r[63:58] == 6'(chan) && r[GA_TRK_RPT_PROMPT] && r[55:53] == GA_TRK_ST_PULL_IN) prompts++;
    end
    window_end(tag);
  endtask

  // A START in time acts at its sample with a PULL_IN report and runs on.
  // One too late sets CMD_ERR.LATE and leaves the channel IDLE (LATE).
  task held_judge(string tag, int chan, int prompts);
    logic [31:0] value;
    logic [31:0] want = trk_model_status(model, chan);

    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq({tag, " CMD_ERR against the model"}, value, trk_model_cmd_err(model));
    chan_expect(tag, chan, want);
    if (want == status_word(GA_TRK_ST_PULL_IN, GA_TRK_RS_NONE, 1'b0)) begin
      held_in_time++;
      check_eq({tag, " CMD_ERR error bits, START in time"}, value[3:0], 0);
      check(prompts >= 2, $sformatf("%s: %0d prompt reports of the START in time", tag, prompts));
      note($sformatf("%s: in time, %0d prompt reports", tag, prompts));
    end else if (want == status_word(GA_TRK_ST_IDLE, GA_TRK_RS_LATE, 1'b0)) begin
      held_late++;
      check_eq({tag, " CMD_ERR, START too late"}, value[13:0], {6'(chan), 4'd0, 4'b1000});
      note({tag, ": too late"});
    end else begin
      tb_error($sformatf("%s: CHAN_STATUS 0x%03h is neither outcome of the START", tag, want));
    end
  endtask

  // One placement: the START written at H + d, its sample in block n + 1 +
  // ahead. Returns the cycle at which channel 30 left the live set,
  // counted from H.
  task held_cmd_round(int index, int d, int ahead, output longint freed);
    string  tag = $sformatf("placement %0d, CMD at H + %0d", index, d);
    int     chan = HELD_CMD_CHAN;
    longint bn;
    longint s0;
    longint hand;
    longint at;
    longint start;
    int     prompts;
    cmd_t   st;

    held_start_all(tag, chan, bn, s0);

    // the model saved, the START staged
    window_begin(tag);
    st = cmd_plain(GA_TRK_OP_START, chan, bn + (1 + ahead) * GA_TRK_BLOCK_SMP + HELD_CMD_OFF);
    st.carr = carrier_word(IF_HZ + held_doppler + 2500.0);
    st.g2 = g2_for_prn(held_prn);
    st.pull = 0;
    st.track = 1;
    cmd_stage(st);

    // block n + 1 handed over, the START written at H + d
    held_watch(chan);
    held_release(tag, bn, hand);
    at = hand + d;
    trk_model_mark_cmd(model);
    held_write(tag, at, chan);
    check(st.sample >= cmd_write_lc - CMD_LEAD && st.sample < cmd_write_lc + CMD_LEAD, $sformatf(
          "%s: START at 0x%0h not in the window of either outcome (last sample 0x%0h)", tag,
          st.sample, cmd_write_lc));
    held_take(tag, chan, at);
    held_wait_idle(tag);
    slot_on = 1'b0;
    held_check_held(tag);
    freed = slot_fall - hand;
    start = slot_start - slot_fall;
    note($sformatf("%s: START started at %0d (row 0 request + %0d), taken at %0d, %s", tag,
                   slot_start - hand, slot_start - slot_req[0], cmd_take_at - hand,
                   held_rows(hand)));

    // where the start fell against the held slot
    if (ahead == 0) begin
      if (at < slot_req[0]) held_pending++;
      if (start >= 0) held_at[start > 3 ? 3 : start]++;
      else note({tag, ": START started before the slot was let go"});
    end

    // the START's first integrations, or its LATE
    fe_mode = FE_RANDOM;
    fe_duty = 100;
    run_samples(st.sample + 3 * SMP_PER_MS + GA_TRK_BLOCK_SMP - longint'(fe_next));
    held_window_end(tag, chan, prompts);
    held_judge(tag, chan, prompts);

    quiesce();
    bank_enable(1'b0);
    reg_write(GA_TRK_R_CMD_ERR, 32'h0F);
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);
    resume();
  endtask

  task test_gap_held_cmd();
    int     d;
    int     index = 0;
    longint first;
    longint freed;

    cycle_limit = 10_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    meas_all();
    held_sets();
    if ($value$plusargs("held_d=%d", d)) begin
      held_cmd_round(0, d, 0, freed);
      return;
    end

    held_cmd_round(index++, HELD_CALIBRATE, 0, first);
    note($sformatf("channel %0d leaves the live set at L = H + %0d", HELD_CMD_CHAN, first));
    foreach (HELD_K[i]) begin
      d = int'(first) + HELD_K[i];
      held_cmd_round(index++, d < 4 ? 4 : d, 0, freed);
    end
    held_cmd_round(index++, int'(first) - 1, 1, freed);

    note($sformatf({"START in time %0d, too late %0d; written before the slot asked %0d,",
                    " started at L %0d, L + 1 %0d, L + 2 %0d, later %0d"}, held_in_time,
                   held_late, held_pending, held_at[0], held_at[1], held_at[2], held_at[3]));
    check(held_pending > 0, "c_trk_held_pending: no START written before the held slot asked");
    for (int k = 0; k < 3; k++)
      check(held_at[k] > 0, $sformatf(
            "c_trk_held_start_l%0d: no START started %0d cycles after the slot was let go", k, k));
    check(held_at[3] > 0, "c_trk_held_start_after: no START started after L + 2");
    check(held_in_time > 0, "no START in time was compared");
  endtask

  // ---------------------------------------------------------------------------
  // trk_gap_held_tic: a TIC in the block of a held slot
  // ---------------------------------------------------------------------------
  // Channels 0 to chan go LOST in block n as in trk_gap_held_cmd, with no
  // START, and a one-shot TIC armed before block n lies in block n + 1. Slot
  // chan of block n + 1 is held until its channel is LOST, so it reads
  // nothing (design 3.1) and no channel is running at the TIC (interface
  // 7.1). The set has no snapshot, so WRITTEN reads zero and SEQ steps at
  // once to the next even value (7.3). Channel 30 is held with the TIC at
  // the first, a middle and the last sample of the block, and channels 20
  // and 38 with the TIC at a random sample.
  // verilog_format: off
  localparam int HELD_TIC_CHAN[5] = '{30, 30, 30, 20, 38};
  localparam int HELD_TIC_OFF [5] = '{0, 1439, 2047, -1, -1};
  // verilog_format: on

  task held_tic_round(int index, int chan, int offset);
    string       tag;
    longint      bn;
    longint      s0;
    longint      hand;
    longint      tic;
    logic [31:0] seq_before;
    logic [31:0] value;
    logic [31:0] lo, hi;

    if (offset < 0) offset = rng.range(1, GA_TRK_BLOCK_SMP - 2);
    tag = $sformatf("round %0d, channel %0d, TIC at sample %0d of block n + 1", index, chan,
                    offset);
    held_start_all(tag, chan, bn, s0);
    tic = bn + GA_TRK_BLOCK_SMP + offset;
    tic_arm(tic, 0);
    reg_read(GA_TRK_R_SEQ, seq_before);
    check(!seq_before[0], $sformatf("%s: SEQ %0d odd before the TIC", tag, seq_before));

    held_watch(chan);
    held_release(tag, bn, hand);
    held_wait_idle(tag);
    slot_on = 1'b0;
    held_check_held(tag);
    note($sformatf("%s: %s", tag, held_rows(hand)));
    fe_mode = FE_NOMINAL;

    // the set against the model, then against the datasheet
    checkpoint(tag);
    meas_now(tag);
    chan_expect(tag, chan, status_word(GA_TRK_ST_LOST, GA_TRK_RS_WEAK, 1'b0));
    reg_read(GA_TRK_R_WRITTEN_LO, lo);
    reg_read(GA_TRK_R_WRITTEN_HI, hi);
    check_eq({tag, " written vector"}, {hi, lo}, 0);
    reg_read(GA_TRK_R_SEQ, value);
    check_eq({tag, " SEQ"}, value, seq_before + 2);
    reg_read(GA_TRK_R_IRQ_STATUS, value);
    check_eq({tag, " IRQ_STATUS.SET against the model"}, value[GA_TRK_IRQ_SET],
             trk_model_irq_status(model) >> GA_TRK_IRQ_SET & 1);

    quiesce();
    bank_enable(1'b0);
    reg_write(GA_TRK_R_IRQ_STATUS, 32'h3F);
    resume();
  endtask

  task test_gap_held_tic();
    cycle_limit = 4_000_000;
    bring_up(-1);
    gen_begin(rng.next());
    meas_all();
    held_sets();
    foreach (HELD_TIC_CHAN[i]) held_tic_round(i, HELD_TIC_CHAN[i], HELD_TIC_OFF[i]);
  endtask

endclass
