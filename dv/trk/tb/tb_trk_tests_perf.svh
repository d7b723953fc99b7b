// =============================================================================
// tb_trk_tests_perf.svh : short top-level runs of the performance scenarios
// =============================================================================

  // This file is included in the body of class trk_tests.

  // verilog_format: off
  localparam real ONE_G_HZ_S = 51.53;
  // verilog_format: on

  task run_perf(string name);
    case (name)
      "trk_perf_pullin": test_perf_pullin();
      "trk_perf_steady": test_perf_steady();
      "trk_perf_fxp":    test_perf_fxp();
      "trk_perf_dyn":    test_perf_dyn();
      default:           test_perf_lost();
    endcase
  endtask

  // The bank takes one sample per cycle here. With one live channel a block
  // takes a few hundred cycles, far below the 2,048 the rate leaves.
  task perf_bring_up(real cn0, real doppler, real rate, output int chan, output int sig);
    int prn = rng.range(1, 32);
    chan = rng.range(0, GA_TRK_CHANNELS - 1);
    bring_up(-1);
    gen_begin(rng.next());
    sig = trk_sig_add(gen, prn, cn0, doppler, rate, rng.uniform(0.0, 1023.0), rng.uniform(0.0, 1.0),
                      1, rng.range(0, 19));
    meas_chans.delete();
    meas_chans.push_back(chan);
    bank_enable(1'b1);
    fe_mode = FE_RANDOM;
    fe_duty = 100;
    run_samples(1000);
    note($sformatf("channel %0d PRN %0d %.1f dB-Hz Doppler %.1f Hz rate %.2f Hz/s", chan, prn, cn0,
                   doppler, rate));
  endtask

  task perf_start(int chan, int sig, real dopp_span, real code_span);
    real    dopp_err = rng.uniform(-dopp_span, dopp_span);
    real    code_err = rng.uniform(-code_span, code_span);
    longint start;
    tic_arm(lead_count() + rng.range(0, 2047), SMP_PER_MS);
    start_on_signal(chan, sig, lead_count(), dopp_err, code_err, 0, 0, 0, 1, start);
    note($sformatf("START at 0x%0h, handover errors %.1f Hz %.3f chip", start, dopp_err, code_err));
  endtask

  // Runs in steps of 10 ms and notes each state change of the model's channel.
  task perf_run(int chan, int ms);
    int last = -1;
    for (int t = 10; t <= ms; t += 10) begin
      int state;
      run_ms(10.0);
      state = int'(trk_model_status(model, chan) & 7);
      if (state != last) note($sformatf("model channel %0d in state %0d by %0d ms", chan, state, t));
      last = state;
    end
  endtask

  task perf_end(string where, int chan, int min_reports);
    checkpoint(where);
    check(rpt_seen >= min_reports, $sformatf("only %0d reports were read", rpt_seen));
    check(sets_checked >= 10, $sformatf("only %0d measurement sets were read", sets_checked));
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task test_perf_pullin();
    int chan, sig;
    cycle_limit = 6_000_000;
    perf_bring_up(40.0, rng.uniform(-4500.0, 4500.0), 0.0, chan, sig);
    perf_start(chan, sig, 250.0, 0.5);
    perf_run(chan, 300);
    perf_end("pull-in", chan, 250);
  endtask

  // zero Doppler, so zero code Doppler
  task test_perf_steady();
    int chan, sig;
    cycle_limit = 6_000_000;
    perf_bring_up(35.0, 0.0, 0.0, chan, sig);
    perf_start(chan, sig, 250.0, 0.5);
    perf_run(chan, 300);
    perf_end("steady", chan, 250);
  endtask

  task test_perf_fxp();
    int chan, sig;
    cycle_limit = 6_000_000;
    perf_bring_up(35.0, rng.uniform(-4500.0, 4500.0), 0.0, chan, sig);
    perf_start(chan, sig, 250.0, 0.5);
    perf_run(chan, 300);
    perf_end("fixed-point loss", chan, 250);
  endtask

  task test_perf_dyn();
    int chan, sig;
    cycle_limit = 6_000_000;
    perf_bring_up(40.0, rng.uniform(-4500.0, 4500.0), rng.range(0, 1) ? ONE_G_HZ_S : -ONE_G_HZ_S,
                  chan, sig);
    perf_start(chan, sig, 50.0, 0.1);
    perf_run(chan, 300);
    perf_end("dynamics", chan, 250);
  endtask

  // The signal stops 40 ms after the start, so the channel goes LOST from
  // PULL_IN within the pull-in set's LOST_N integrations.
  task test_perf_lost();
    int     chan, sig;
    longint stop;
    int     state;
    cycle_limit = 6_000_000;
    perf_bring_up(45.0, rng.uniform(-4500.0, 4500.0), 0.0, chan, sig);
    perf_start(chan, sig, 50.0, 0.1);
    run_ms(40.0);

    stop = longint'(fe_next) + rng.range(0, 2047);
    apb_close();
    while (longint'(fe_next) < stop) drive_edge();
    trk_sig_off(gen, sig);
    note($sformatf("signal off from sample 0x%0h", stop));

    perf_run(chan, 200);
    perf_end("loss of signal", chan, 100);
    channel_state(chan, state);
    check_eq("channel state after the signal stopped", state, GA_TRK_ST_LOST);
    check_eq("channel status against the model", trk_model_status(model, chan),
             {26'd0, GA_TRK_RS_WEAK, 1'b0, GA_TRK_ST_LOST});
  endtask
