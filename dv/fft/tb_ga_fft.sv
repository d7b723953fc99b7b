// =============================================================================
// tb_ga_fft.sv : transform engine testbench against the reference model
// =============================================================================

`timescale 1ns / 1ps

module tb_ga_fft;

  `include "ga_defs.vh"
  `include "ga_model_dpi.svh"

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  localparam int NPT = 2048;
  localparam int NWORD = 1024;
  localparam int CORR_BUDGET = 22900;
  localparam int CODE_BUDGET = 13000;
  localparam int PROGRAM_LIMIT = 200000;
  localparam int REP_MAX = 8685;
  localparam int REP_MAG_MAX = 8686;
  localparam int MSG_LIMIT = 40;

  typedef enum int {
    PRG_IDLE,
    PRG_CORR,
    PRG_CODE
  } prg_e;

  typedef enum int {
    GRANT_HIGH,
    GRANT_LATE,
    GRANT_TOGGLE
  } grant_e;

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #7.635 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic seq_fft_start = 1'b0;
  logic seq_fft_code = 1'b0;
  logic seq_abort = 1'b0;
  logic seq_p20_grant = 1'b1;
  logic fft_busy, fft_done, fft_pass_done;
  logic [5:0] fft_pass_id;
  logic fft_rep_start;
  logic cap_rep_valid = 1'b0;
  logic [15:0] cap_rep_a_re = '0, cap_rep_a_im = '0, cap_rep_b_re = '0, cap_rep_b_im = '0;
  logic fft_code_start;
  logic code_smp_valid = 1'b0;
  logic [1:0] code_smp = '0;
  logic fft_code_wr_en;
  logic [9:0] fft_code_wr_addr;
  logic [47:0] fft_code_wr_data;
  logic fft_code_exp_valid;
  logic [6:0] fft_code_exp;
  logic fft_code_rd_en;
  logic [9:0] fft_code_rd_addr;
  logic [47:0] code_rd_data = '0;
  logic [6:0] code_exp = '0;
  logic fft_p20_start;
  logic [6:0] fft_cell_exp;
  logic fft_out_valid;
  logic [9:0] fft_out_idx;
  logic [15:0] fft_out_a_re, fft_out_a_im, fft_out_b_re, fft_out_b_im;

  ga_fft #(
      .LOG2N(GA_LOG2N)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_fft_start     (seq_fft_start),
      .seq_fft_code      (seq_fft_code),
      .seq_abort         (seq_abort),
      .seq_p20_grant     (seq_p20_grant),
      .fft_busy          (fft_busy),
      .fft_done          (fft_done),
      .fft_pass_done     (fft_pass_done),
      .fft_pass_id       (fft_pass_id),
      .fft_rep_start     (fft_rep_start),
      .cap_rep_valid     (cap_rep_valid),
      .cap_rep_a_re      (cap_rep_a_re),
      .cap_rep_a_im      (cap_rep_a_im),
      .cap_rep_b_re      (cap_rep_b_re),
      .cap_rep_b_im      (cap_rep_b_im),
      .fft_code_start    (fft_code_start),
      .code_smp_valid    (code_smp_valid),
      .code_smp          (code_smp),
      .fft_code_wr_en    (fft_code_wr_en),
      .fft_code_wr_addr  (fft_code_wr_addr),
      .fft_code_wr_data  (fft_code_wr_data),
      .fft_code_exp_valid(fft_code_exp_valid),
      .fft_code_exp      (fft_code_exp),
      .fft_code_rd_en    (fft_code_rd_en),
      .fft_code_rd_addr  (fft_code_rd_addr),
      .code_rd_data      (code_rd_data),
      .code_exp          (code_exp),
      .fft_p20_start     (fft_p20_start),
      .fft_cell_exp      (fft_cell_exp),
      .fft_out_valid     (fft_out_valid),
      .fft_out_idx       (fft_out_idx),
      .fft_out_a_re      (fft_out_a_re),
      .fft_out_a_im      (fft_out_a_im),
      .fft_out_b_re      (fft_out_b_re),
      .fft_out_b_im      (fft_out_b_im)
  );

  // ---------------------------------------------------------------------------
  // Result bookkeeping
  // ---------------------------------------------------------------------------
  string test_name;
  int errors = 0;
  int checks = 0;

  function automatic void report(string what);
    errors++;
    if (errors <= MSG_LIMIT) $display("ERROR  cycle %0d  %s", cycle, what);
    if (errors == MSG_LIMIT) $display("ERROR  further messages suppressed");
  endfunction

  function automatic bit expect_that(bit ok, string what);
    checks++;
    if (!ok) report(what);
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Program state
  // ---------------------------------------------------------------------------
  prg_e   prg_kind = PRG_IDLE;
  bit     prg_active = 1'b0;
  bit     prg_finished = 1'b0;
  bit     aborting = 1'b0;
  int     next_pass = 0;
  bit     write_closed = 1'b0;
  longint start_cycle = 0;
  longint done_cycle = 0;
  longint quiet_from = -1;

  // stimulus
  int     in_re               [NPT];
  int     in_im               [NPT];
  bit     chip_bit            [NPT];
  int     rep_gap_pct = 0;
  int     code_gap_pct = 0;
  int     stream_latency = 2;

  // ---------------------------------------------------------------------------
  // Replay stream source
  // ---------------------------------------------------------------------------
  int     rep_left = 0;
  int     rep_n = 0;
  int     rep_wait = 0;
  int     rep_starts = 0;

  always @(posedge clk) begin
    cap_rep_valid <= 1'b0;
    if (!rst_n || seq_abort) begin
      rep_left = 0;
    end else if (fft_rep_start) begin
      if (!aborting) begin
        rep_starts++;
        void'(expect_that(prg_kind == PRG_CORR, "fft_rep_start outside a correlation program"));
        void'(expect_that(rep_left == 0, "fft_rep_start during a replay"));
      end
      rep_left = NWORD;
      rep_n    = 0;
      rep_wait = stream_latency - 1;
    end else if (rep_left > 0) begin
      if (rep_wait > 0) rep_wait--;
      else if (rep_gap_pct == 0 || $urandom_range(99) >= rep_gap_pct) begin
        cap_rep_valid <= 1'b1;
        cap_rep_a_re  <= 16'(in_re[rep_n]);
        cap_rep_a_im  <= 16'(in_im[rep_n]);
        cap_rep_b_re  <= 16'(in_re[rep_n+NWORD]);
        cap_rep_b_im  <= 16'(in_im[rep_n+NWORD]);
        rep_n++;
        rep_left--;
        if (rep_gap_pct >= 40 && rep_n == 700) rep_wait = 300;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Code stream source
  // ---------------------------------------------------------------------------
  int code_left = 0;
  int code_n = 0;
  int code_wait = 0;
  int code_starts = 0;

  always @(posedge clk) begin
    code_smp_valid <= 1'b0;
    if (!rst_n || seq_abort) begin
      code_left = 0;
    end else if (fft_code_start) begin
      if (!aborting) begin
        code_starts++;
        void'(expect_that(prg_kind == PRG_CODE, "fft_code_start outside a code program"));
        void'(expect_that(code_left == 0, "fft_code_start during a code stream"));
      end
      code_left = NWORD;
      code_n    = 0;
      code_wait = stream_latency - 1;
    end else if (code_left > 0) begin
      if (code_wait > 0) code_wait--;
      else if (code_gap_pct == 0 || $urandom_range(99) >= code_gap_pct) begin
        code_smp_valid <= 1'b1;
        code_smp       <= {chip_bit[2*code_n+1], chip_bit[2*code_n]};
        code_n++;
        code_left--;
        if (code_gap_pct >= 40 && code_n == 700) code_wait = 300;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Code RAM model
  // ---------------------------------------------------------------------------
  logic [47:0] cram[NWORD];
  logic [47:0] cram_q = '0;
  int cram_writes[NWORD];
  bit cram_read_rows[NWORD];
  int exp_pulses = 0;
  longint last_wr_cycle = 0;
  longint exp_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && !aborting) begin
      if (fft_code_wr_en) begin
        void'(expect_that(prg_kind == PRG_CODE, "fft_code_wr_en outside a code program"));
        void'(expect_that(!fft_code_rd_en, "code RAM read and write on one cycle"));
        cram[fft_code_wr_addr] = fft_code_wr_data;
        cram_writes[fft_code_wr_addr]++;
        last_wr_cycle = cycle;
      end
      if (fft_code_rd_en) begin
        cram_read_rows[fft_code_rd_addr] = 1'b1;
        void'(expect_that(prg_kind == PRG_CORR, "fft_code_rd_en outside a correlation program"));
      end
      if (fft_code_exp_valid) begin
        exp_pulses++;
        exp_cycle = cycle;
        void'(expect_that(
            last_wr_cycle < cycle, "fft_code_exp_valid before the last code RAM write"
        ));
        void'(expect_that(prg_kind == PRG_CODE, "fft_code_exp_valid outside a code program"));
        code_exp = fft_code_exp;
      end
    end
    if (fft_code_rd_en && !fft_code_wr_en) cram_q <= cram[fft_code_rd_addr];
    code_rd_data <= cram_q;
  end

  // ---------------------------------------------------------------------------
  // Output stream sink
  // ---------------------------------------------------------------------------
  int           out_re               [NPT];
  int           out_im               [NPT];
  int           sink_count = 0;
  bit           sink_armed = 1'b0;
  int           p20_starts = 0;
  logic   [6:0] cell_exp_q = '0;
  longint       last_beat_cycle = 0;
  logic         grant_q = 1'b1;
  bit           cell_exp_held = 1'b0;

  always @(posedge clk) begin
    grant_q <= seq_p20_grant;
    if (!rst_n || seq_abort || aborting) begin
      sink_armed    = 1'b0;
      sink_count    = 0;
      cell_exp_held = 1'b0;
    end else begin
      if (cell_exp_held && !fft_p20_start && fft_cell_exp != cell_exp_q) begin
        report($sformatf("fft_cell_exp changed to %0d before the next fft_p20_start", fft_cell_exp
               ));
        cell_exp_held = 1'b0;
      end
      if (fft_out_valid) begin
        if (expect_that(sink_armed, "output beat without a preceding fft_p20_start")) begin
          void'(expect_that(
              fft_out_idx == 10'(sink_count),
              $sformatf(
                  "fft_out_idx %0d, expected %0d", fft_out_idx, sink_count)
          ));
          void'(expect_that(fft_cell_exp == cell_exp_q, "fft_cell_exp changed during the stream"));
          out_re[sink_count]       = int'($signed(fft_out_a_re));
          out_im[sink_count]       = int'($signed(fft_out_a_im));
          out_re[sink_count+NWORD] = int'($signed(fft_out_b_re));
          out_im[sink_count+NWORD] = int'($signed(fft_out_b_im));
          sink_count++;
          if (sink_count == NWORD) begin
            sink_armed      = 1'b0;
            last_beat_cycle = cycle;
          end
        end
      end else if (sink_armed && sink_count > 0) begin
        report($sformatf("output stream broken after %0d beats", sink_count));
        sink_armed = 1'b0;
      end
      if (fft_p20_start) begin
        p20_starts++;
        void'(expect_that(!sink_armed || sink_count == 0, "fft_p20_start during an output stream"));
        void'(expect_that(seq_p20_grant || grant_q, "fft_p20_start while seq_p20_grant is low"));
        void'(expect_that(
            prg_kind == PRG_CORR && next_pass == 20,
            $sformatf(
                "fft_p20_start before pass 19 completed (next pass %0d)", next_pass)
        ));
        sink_armed    = 1'b1;
        sink_count    = 0;
        cell_exp_q    = fft_cell_exp;
        cell_exp_held = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank contents against the model
  // ---------------------------------------------------------------------------
  function automatic int bank_point(int p);
    int j;
    int row;
    logic [63:0] word;
    j   = p >> 1;
    row = j >> 1;
    if (^j[9:0]) word = dut.u_bank1.ram_mem[row];
    else word = dut.u_bank0.ram_mem[row];
    return (p & 1) ? int'(word[63:32]) : int'(word[31:0]);
  endfunction

  function automatic string point_text(logic [31:0] v);
    shortint re, im;
    re = v[15:0];
    im = v[31:16];
    return $sformatf("(%0d, %0d)", re, im);
  endfunction

  function automatic void compare_banks(int pass);
    string detail;
    int bad;
    int expected;
    int seen;
    bad = 0;
    for (int p = 0; p < NPT; p++) begin
      expected = ga_mdl_fft_point(pass, p);
      seen     = bank_point(p);
      checks++;
      if (seen != expected) begin
        bad++;
        if (bad <= 3) begin
          detail = $sformatf("expected %s seen %s", point_text(expected), point_text(seen));
          report($sformatf("pass %0d point %0d %s", pass, p, detail));
        end
      end
    end
    if (bad > 0)
      report($sformatf("pass %0d: %0d of %0d points differ from the model", pass, bad, NPT));
  endfunction

  // ---------------------------------------------------------------------------
  // Pass, done and busy monitor
  // ---------------------------------------------------------------------------
  int done_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && !aborting) begin
      if (fft_pass_done) begin
        void'(expect_that(prg_active, "fft_pass_done outside a program"));
        void'(expect_that(fft_busy, "fft_pass_done while fft_busy is low"));
        if (expect_that(
                fft_pass_id == 6'(next_pass),
                $sformatf(
                    "fft_pass_id %0d, expected %0d", fft_pass_id, next_pass)
            )) begin
          if (prg_kind == PRG_CORR && fft_pass_id <= 19) compare_banks(fft_pass_id);
          if (prg_kind == PRG_CODE && fft_pass_id >= 32 && fft_pass_id <= 42)
            compare_banks(fft_pass_id);
        end
        if (fft_pass_id == 19 || fft_pass_id == 42) write_closed = 1'b1;
        next_pass = int'(fft_pass_id) + 1;
      end
      if (fft_done) begin
        done_pulses++;
        void'(expect_that(prg_active, "fft_done outside a program"));
        if (prg_kind == PRG_CORR) begin
          void'(expect_that(
              next_pass == 21, $sformatf("fft_done after pass %0d, expected 20", next_pass - 1)
          ));
          void'(expect_that(
              sink_count == NWORD && last_beat_cycle < cycle, "fft_done before the last output beat"
          ));
        end else if (prg_kind == PRG_CODE) begin
          void'(expect_that(next_pass == 44,
                            $sformatf("fft_done after pass %0d, expected 43", next_pass - 1)));
        end
        prg_active   = 1'b0;
        prg_finished = 1'b1;
        done_cycle   = cycle;
      end
      if (prg_active && cycle >= start_cycle + 2 && !fft_busy) begin
        report("fft_busy low during a program");
        prg_active = 1'b0;
      end
      if (!prg_active && prg_finished && cycle >= done_cycle + 2 && fft_busy && !seq_fft_start)
        report("fft_busy high after fft_done");
    end
  end

  // ---------------------------------------------------------------------------
  // Quiet check after an abort
  // ---------------------------------------------------------------------------
  int quiet_checks = 0;

  always @(posedge clk) begin
    if (quiet_from >= 0 && cycle >= quiet_from) begin
      quiet_checks++;
      checks++;
      if (fft_busy) report("fft_busy still high 4 cycles after seq_abort");
      if (fft_done | fft_pass_done | fft_rep_start | fft_code_start | fft_p20_start |
          fft_out_valid | fft_code_wr_en | fft_code_rd_en | fft_code_exp_valid)
        report($sformatf(
               "activity after abort: done %b pass %b rep %b code %b p20 %b out %b wr %b rd %b exp %b",
               fft_done,
               fft_pass_done,
               fft_rep_start,
               fft_code_start,
               fft_p20_start,
               fft_out_valid,
               fft_code_wr_en,
               fft_code_rd_en,
               fft_code_exp_valid
               ));
    end
  end

  // ---------------------------------------------------------------------------
  // Bank access order
  // ---------------------------------------------------------------------------
  int bank_checks;
  int bank_errors;

  fft_bank_mon #(
      .AW(GA_BANK_AW)
  ) u_bank_mon (
      .clk         (clk),
      .prg_start   (seq_fft_start),
      .prg_stop    (seq_abort | fft_done),
      .write_closed(write_closed),
      .en0         (dut.u_bank0.ram_en),
      .we0         (dut.u_bank0.ram_we),
      .addr0       (dut.u_bank0.ram_addr),
      .en1         (dut.u_bank1.ram_en),
      .we1         (dut.u_bank1.ram_we),
      .addr1       (dut.u_bank1.ram_addr),
      .checks      (bank_checks),
      .errors      (bank_errors)
  );

  // ---------------------------------------------------------------------------
  // Stimulus builders
  // ---------------------------------------------------------------------------
  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic int round_away(real v);
    return (v >= 0.0) ? int'($floor(v + 0.5)) : -int'($floor(-v + 0.5));
  endfunction

  function automatic void fill_random(int limit);
    int re, im;
    for (int n = 0; n < NPT; n++) begin
      do begin
        re = rand_range(-limit, limit);
        im = rand_range(-limit, limit);
      end while (longint'(re) * re + longint'(im) * im > longint'(REP_MAG_MAX) * REP_MAG_MAX);
      in_re[n] = re;
      in_im[n] = im;
    end
  endfunction

  function automatic void fill_const(int re, int im);
    for (int n = 0; n < NPT; n++) begin
      in_re[n] = re;
      in_im[n] = im;
    end
  endfunction

  function automatic void fill_alternating(int re, int im);
    for (int n = 0; n < NPT; n++) begin
      in_re[n] = (n % 2 == 0) ? re : -re;
      in_im[n] = (n % 2 == 0) ? im : -im;
    end
  endfunction

  function automatic void fill_impulse(int at, int re, int im);
    fill_const(0, 0);
    in_re[at] = re;
    in_im[at] = im;
  endfunction

  function automatic void fill_max_magnitude();
    real angle;
    for (int n = 0; n < NPT; n++) begin
      angle    = 6.283185307179586 * real'($urandom_range(65535)) / 65536.0;
      in_re[n] = round_away(8685.0 * $cos(angle));
      in_im[n] = round_away(8685.0 * $sin(angle));
    end
  endfunction

  // Replay of a code at a phase, carrier word and 2-bit quantization as
  // ga_capture would deliver it, with the wipe-off tables built here.
  function automatic void fill_replay(int g2, int phase, bit [31:0] carrier);
    int wc[1024], ws[1024];
    int i_val, q_val, chip;
    bit [31:0] theta;
    int u;
    for (int k = 0; k < 1024; k++) begin
      wc[k] = round_away(2047.0 * $cos(6.283185307179586 * k / 1024.0));
      ws[k] = round_away(2047.0 * $sin(6.283185307179586 * k / 1024.0));
    end
    for (int n = 0; n < NPT; n++) begin
      chip     = ga_mdl_code_chip(g2, (((n + phase) % NPT) * 1023) / NPT);
      i_val    = (chip != 0 ? -1 : 1) * (($urandom_range(3) == 0) ? 1 : 3);
      q_val    = ($urandom_range(1) != 0 ? -1 : 1) * (($urandom_range(1) == 0) ? 1 : 3);
      theta    = 32'(n) * carrier;
      u        = int'(theta[31:22]);
      in_re[n] = i_val * wc[u] + q_val * ws[u];
      in_im[n] = q_val * wc[u] - i_val * ws[u];
    end
  endfunction

  // Period-8 input whose stage 9 outputs at points 5 and 7 are 16383, so
  // that after the P9 shift of 1 both are 8192 and their stage 10 sum is
  // 16384, which sets the P10 shift to 3. Only even offsets keep the two
  // points in one butterfly. Bit 0 of offset_conj selects the conjugate.
  function automatic void fill_p10_edge(int sign, int offset_conj);
    int pattern_re[8] = '{0, 5793, 0, -5793, 0, -5792, 0, 5792};
    int pattern_im[8] = '{0, 5792, 0, 5792, 0, -5792, 0, -5792};
    int offset = offset_conj & ~1;
    int conj = (offset_conj & 1) ? -1 : 1;
    for (int n = 0; n < NPT; n++) begin
      in_re[n] = sign * pattern_re[(n+offset)%8];
      in_im[n] = sign * conj * pattern_im[(n+offset)%8];
    end
  endfunction

  // Chip sequences that no G2 state gives: constant 0 or 1, and alternating
  // from 0 or from 1. Each clips one real component at stage 11.
  function automatic void load_chip_pattern(int pattern);
    for (int n = 0; n < NPT; n++) begin
      chip_bit[n] = pattern < 2 ? pattern[0] : 1'((n + pattern) & 1);
      ga_mdl_code_chip_set(n, int'(chip_bit[n]));
    end
  endfunction

  function automatic void load_chips(int g2);
    int chips[1023];
    for (int c = 0; c < 1023; c++) chips[c] = ga_mdl_code_chip(g2, c);
    for (int n = 0; n < NPT; n++) chip_bit[n] = chips[(n*1023)/NPT] != 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Model set-up
  // ---------------------------------------------------------------------------
  int cs_re[NPT];
  int cs_im[NPT];

  function automatic void write_cram_from_cs();
    for (int j = 0; j < NWORD; j++)
    cram[j] = {12'(cs_im[2*j+1]), 12'(cs_re[2*j+1]), 12'(cs_im[2*j]), 12'(cs_re[2*j])};
  endfunction

  function automatic void spectrum_from_code(int g2);
    int v;
    ga_mdl_code_program(g2);
    for (int p = 0; p < NPT; p++) begin
      v        = ga_mdl_code_cs(p);
      cs_re[p] = int'($signed(v[11:0]));
      cs_im[p] = int'($signed(v[23:12]));
    end
    write_cram_from_cs();
    code_exp = 7'(ga_mdl_code_exp());
  endfunction

  function automatic void spectrum_random(int limit);
    for (int p = 0; p < NPT; p++) begin
      cs_re[p] = rand_range(-limit, limit);
      cs_im[p] = rand_range(-limit, limit);
      ga_mdl_fft_set_cs(p, cs_re[p], cs_im[p]);
    end
    write_cram_from_cs();
  endfunction

  function automatic void spectrum_unit();
    for (int p = 0; p < NPT; p++) begin
      cs_re[p] = GA_CS_MAX;
      cs_im[p] = 0;
      ga_mdl_fft_set_cs(p, cs_re[p], cs_im[p]);
    end
    write_cram_from_cs();
  endfunction

  function automatic int model_shift_sum();
    int sum = 0;
    for (int pass = 0; pass <= 20; pass++) sum += ga_mdl_fft_shift(pass);
    return sum;
  endfunction

  // The model keeps its own code exponent. It is recovered from E_m and the
  // pass shifts and driven on code_exp, because ga_code would hold it.
  function automatic void model_corr(bit code_spectrum);
    int ec;
    for (int n = 0; n < NPT; n++) ga_mdl_fft_set_input(n, in_re[n], in_im[n]);
    ga_mdl_fft_corr();
    ec = ga_mdl_fft_exp() - model_shift_sum();
    if (code_spectrum)
      void'(expect_that(
          ec == ga_mdl_code_exp(),
          $sformatf(
              "model E_m minus shifts gives E_c %0d, ga_mdl_code_exp gives %0d",
              ec,
              ga_mdl_code_exp())
      ));
    else code_exp = 7'(ec);
  endfunction

  // ---------------------------------------------------------------------------
  // Program control
  // ---------------------------------------------------------------------------
  task automatic start_program(bit code);
    @(posedge clk);
    seq_fft_code  <= code;
    seq_fft_start <= 1'b1;
    prg_kind     = code ? PRG_CODE : PRG_CORR;
    prg_active   = 1'b1;
    prg_finished = 1'b0;
    aborting     = 1'b0;
    quiet_from   = -1;
    next_pass    = code ? 32 : 0;
    write_closed = 1'b0;
    start_cycle  = cycle + 1;
    rep_starts   = 0;
    code_starts  = 0;
    p20_starts   = 0;
    sink_count   = 0;
    exp_pulses   = 0;
    done_pulses  = 0;
    foreach (cram_writes[j]) cram_writes[j] = 0;
    foreach (cram_read_rows[j]) cram_read_rows[j] = 1'b0;
    @(posedge clk);
    seq_fft_start <= 1'b0;
  endtask

  task automatic finish_test();
    int total;
    total = checks + bank_checks;
    if (bank_errors > 0) $display("ERROR  bank monitor reported %0d errors", bank_errors);
    $display("checks %0d (bank order %0d, idle after abort %0d), errors %0d", total, bank_checks,
             quiet_checks, errors + bank_errors);
    if (errors == 0 && bank_errors == 0 && total > 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      if (total == 0) $display("ERROR  no checks ran");
      $display("FAIL %s", test_name);
      $fatal(1, "%s failed", test_name);
    end
  endtask

  task automatic watchdog_trip(string what);
    $display("WATCHDOG %s after %0d cycles (next pass %0d)", what, cycle - start_cycle, next_pass);
    errors++;
    @(posedge clk);
    seq_abort <= 1'b1;
    @(posedge clk);
    seq_abort <= 1'b0;
    finish_test();
  endtask

  // Waits for fft_done while driving seq_p20_grant. GRANT_LATE holds the
  // grant low until grant_hold cycles after pass 19, GRANT_TOGGLE drops it
  // for a while during the early passes.
  task automatic wait_done(grant_e grant, int grant_hold, output longint cycles);
    longint p19_cycle = -1;
    seq_p20_grant <= (grant == GRANT_HIGH);
    while (!prg_finished) begin
      @(posedge clk);
      if (cycle - start_cycle > PROGRAM_LIMIT) watchdog_trip("program did not finish");
      case (grant)
        GRANT_LATE: begin
          if (next_pass == 20 && p19_cycle < 0) p19_cycle = cycle;
          if (p19_cycle >= 0 && cycle >= p19_cycle + grant_hold) seq_p20_grant <= 1'b1;
          else if (p20_starts != 0) report("P20 started before the grant was raised");
        end
        GRANT_TOGGLE: begin
          if (next_pass >= 3 && next_pass < 8) seq_p20_grant <= (cycle % 97) < 40;
          else seq_p20_grant <= next_pass < 3 || next_pass >= 8;
        end
        default: seq_p20_grant <= 1'b1;
      endcase
    end
    seq_p20_grant <= 1'b1;
    cycles = done_cycle - start_cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Program runs
  // ---------------------------------------------------------------------------
  // Model must already hold the inputs and the spectrum.
  task automatic run_corr(string label, grant_e grant, int grant_hold, bit bound_check,
                          output longint cycles);
    int expected, bad;
    int fails_before;
    fails_before = errors;
    start_program(1'b0);
    wait_done(grant, grant_hold, cycles);
    void'(expect_that(rep_starts == 1, $sformatf("%0d replay starts, expected 1", rep_starts)));
    void'(expect_that(code_starts == 0, "code stream started in a correlation program"));
    void'(expect_that(
        p20_starts == 1, $sformatf("%0d fft_p20_start pulses, expected 1", p20_starts)
    ));
    void'(expect_that(
        cram_read_rows.sum() with (int'(item)) == NWORD,
        $sformatf(
            "P10 read %0d of %0d code RAM rows", cram_read_rows.sum() with (int'(item)), NWORD)
    ));
    void'(expect_that(done_pulses == 1, "more than one fft_done"));
    void'(expect_that(
        int'(cell_exp_q) == ga_mdl_fft_exp(),
        $sformatf(
            "fft_cell_exp %0d, expected %0d", cell_exp_q, ga_mdl_fft_exp())
    ));
    bad = 0;
    for (int n = 0; n < NPT; n++) begin
      expected = ga_mdl_fft_point(20, n);
      checks++;
      if (out_re[n] != int'($signed(
              expected[15:0]
          )) || out_im[n] != int'($signed(
              expected[31:16]
          ))) begin
        bad++;
        if (bad <= 3)
          report($sformatf(
                 "P20 output %0d expected %s seen (%0d, %0d)",
                 n,
                 point_text(
                     expected
                 ),
                 out_re[n],
                 out_im[n]
                 ));
      end
    end
    if (bad > 0) report($sformatf("P20: %0d of %0d outputs differ from the model", bad, NPT));
    if (bound_check) check_inverse_bound();
    $display("corr  %-28s cycles %6d  E_m %2d  E_c %2d  %s", label, cycles, cell_exp_q, code_exp,
             errors == fails_before ? "ok" : "MISMATCH");
  endtask

  // A negative pattern runs the Gold code of prn, else the chip pattern.
  task automatic run_code(string label, int prn, int pattern, output longint cycles);
    int g2;
    int fails_before;
    int clips;
    logic [31:0] even, odd;
    logic [47:0] row;
    fails_before = errors;
    if (pattern < 0) begin
      g2 = ga_mdl_g2_for_prn(prn);
      load_chips(g2);
      ga_mdl_code_program(g2);
    end else begin
      load_chip_pattern(pattern);
      clips = ga_mdl_code_program_chips();
      $display("code  %-28s model clips %0d components", label, clips);
      void'(expect_that(clips > 0, $sformatf("%s: the model clips no component", label)));
    end
    start_program(1'b1);
    wait_done(GRANT_HIGH, 0, cycles);
    void'(expect_that(
        code_starts == 1, $sformatf("%0d code stream starts, expected 1", code_starts)
    ));
    void'(expect_that(rep_starts == 0, "replay started in a code program"));
    void'(expect_that(p20_starts == 0, "fft_p20_start in a code program"));
    void'(expect_that(
        exp_pulses == 1, $sformatf("%0d fft_code_exp_valid pulses, expected 1", exp_pulses)
    ));
    void'(expect_that(exp_cycle <= done_cycle, "fft_code_exp_valid after fft_done"));
    void'(expect_that(
        int'(code_exp) == ga_mdl_code_exp(),
        $sformatf(
            "fft_code_exp %0d, expected %0d", code_exp, ga_mdl_code_exp())
    ));
    for (int j = 0; j < NWORD; j++) begin
      even = ga_mdl_code_cs(2 * j);
      odd  = ga_mdl_code_cs(2 * j + 1);
      row  = {odd[23:0], even[23:0]};
      void'(expect_that(cram_writes[j] > 0, $sformatf("code RAM row %0d never written", j)));
      void'(expect_that(
          cram[j][23:0] == row[23:0],
          $sformatf(
              "code row %0d position %0d expected %h seen %h", j, 2 * j, row[23:0], cram[j][23:0])
      ));
      void'(expect_that(
          cram[j][47:24] == row[47:24],
          $sformatf(
              "code row %0d position %0d expected %h seen %h",
              j,
              2 * j + 1,
              row[47:24],
              cram[j][47:24])
      ));
    end
    $display("code  %-28s cycles %6d  E_c %2d  %s", label, cycles, code_exp,
             errors == fails_before ? "ok" : "MISMATCH");
  endtask

  // ---------------------------------------------------------------------------
  // Forward-then-inverse bound
  // ---------------------------------------------------------------------------
  // Every component of y * 2^E / 2047 must lie within 2 + M_in / 128 of x.
  function automatic void check_inverse_bound();
    int m_in, e_sum;
    real limit, worst, err_re, err_im, scale;
    int bad;
    m_in = 0;
    for (int n = 0; n < NPT; n++) begin
      if ((in_re[n] < 0 ? -in_re[n] : in_re[n]) > m_in) m_in = in_re[n] < 0 ? -in_re[n] : in_re[n];
      if ((in_im[n] < 0 ? -in_im[n] : in_im[n]) > m_in) m_in = in_im[n] < 0 ? -in_im[n] : in_im[n];
    end
    e_sum = int'(cell_exp_q) - int'(code_exp);
    void'(expect_that(
        e_sum == model_shift_sum(),
        $sformatf(
            "sum of pass shifts %0d, model %0d", e_sum, model_shift_sum())
    ));
    scale = real'(longint'(1) << e_sum) / 2047.0;
    limit = 2.0 + real'(m_in) / 128.0;
    worst = 0.0;
    bad   = 0;
    for (int n = 0; n < NPT; n++) begin
      err_re = real'(out_re[n]) * scale - real'(in_re[n]);
      err_im = real'(out_im[n]) * scale - real'(in_im[n]);
      if (err_re < 0.0) err_re = -err_re;
      if (err_im < 0.0) err_im = -err_im;
      if (err_re > worst) worst = err_re;
      if (err_im > worst) worst = err_im;
      checks += 2;
      if (err_re > limit || err_im > limit) begin
        bad++;
        if (bad <= 3)
          report($sformatf(
                 "inverse point %0d: x (%0d, %0d) y (%0d, %0d) E %0d error %.2f above %.2f",
                 n,
                 in_re[n],
                 in_im[n],
                 out_re[n],
                 out_im[n],
                 e_sum,
                 err_re > err_im ? err_re : err_im,
                 limit
                 ));
      end
    end
    $display("      inverse bound  M_in %0d  E %0d  worst error %.3f  limit %.3f  violations %0d",
             m_in, e_sum, worst, limit, bad);
  endfunction

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  // Pulses seq_abort once the program has reached target_pass and run for
  // offset more cycles (or offset output beats in P20), then watches the
  // engine stay idle for settle cycles.
  task automatic abort_run(string label, int target_pass, int offset, int settle, grant_e grant);
    int     beats;
    longint abort_cycle;
    longint limit;
    start_program(target_pass >= 32);
    seq_p20_grant <= (grant == GRANT_HIGH);
    limit = start_cycle + PROGRAM_LIMIT;
    while (next_pass < target_pass || (target_pass == 20 && grant == GRANT_HIGH && sink_count < offset)) begin
      @(posedge clk);
      if (cycle > limit) watchdog_trip($sformatf("%s: pass %0d never reached", label, target_pass));
    end
    if (target_pass != 20 || grant != GRANT_HIGH) repeat (offset) @(posedge clk);
    void'(expect_that(!prg_finished, $sformatf("%s: program finished before the abort", label)));
    beats = sink_count;
    seq_abort <= 1'b1;
    abort_cycle = cycle + 1;
    aborting    = 1'b1;
    quiet_from  = abort_cycle + 4;
    prg_active  = 1'b0;
    @(posedge clk);
    seq_abort <= 1'b0;
    repeat (settle) @(posedge clk);
    $display("abort %-28s at cycle %0d of the program, pass %0d, %0d beats, idle %0d cycles",
             label, abort_cycle - start_cycle, next_pass, beats, settle);
    quiet_from = -1;
    aborting   = 1'b0;
    prg_kind   = PRG_IDLE;
    seq_p20_grant <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Test plans
  // ---------------------------------------------------------------------------
  // Each test is a list of steps run by one loop, which keeps the generated
  // code small enough to build quickly.
  typedef enum int {
    STEP_CORR,
    STEP_CODE,
    STEP_ABORT
  } step_e;

  typedef enum int {
    IN_KEEP,
    IN_RANDOM,
    IN_SMALL,
    IN_CONST,
    IN_ALTERNATING,
    IN_IMPULSE,
    IN_MAX_MAGNITUDE,
    IN_REPLAY,
    IN_P10_EDGE,
    IN_CHIP_PATTERN
  } input_e;

  typedef enum int {
    CS_KEEP,
    CS_CODE,
    CS_RANDOM,
    CS_UNIT,
    CS_ENGINE
  } spectrum_e;

  typedef struct {
    step_e     kind;
    string     label;
    input_e    stim;
    int        re;
    int        im;
    spectrum_e cs;
    int        prn;
    int        gap;
    grant_e    grant;
    int        hold;
    bit        bound;
    int        target;
    int        offset;
    int        budget;
  } step_t;

  step_t plan[$];
  bit    spectrum_is_code = 1'b0;

  function automatic void add_corr(string label, input_e stim, int re, int im, spectrum_e cs,
                                   int prn, int gap, grant_e grant = GRANT_HIGH, int hold = 0,
                                   bit bound = 1'b0, int budget = 0);
    step_t s;
    s.kind   = STEP_CORR;
    s.label  = label;
    s.stim   = stim;
    s.re     = re;
    s.im     = im;
    s.cs     = cs;
    s.prn    = prn;
    s.gap    = gap;
    s.grant  = grant;
    s.hold   = hold;
    s.bound  = bound;
    s.target = 0;
    s.offset = 0;
    s.budget = budget;
    plan.push_back(s);
  endfunction

  function automatic void add_code(string label, int prn, int gap, int budget = 0);
    add_corr(label, IN_KEEP, 0, 0, CS_KEEP, prn, gap, GRANT_HIGH, 0, 1'b0, budget);
    plan[$].kind = STEP_CODE;
  endfunction

  function automatic void add_code_chips(string label, int pattern, int gap);
    add_code(label, 0, gap);
    plan[$].stim = IN_CHIP_PATTERN;
    plan[$].re   = pattern;
  endfunction

  // The abort falls offset to offset + spread cycles into the target pass.
  // The engine is then left idle for 5 to 600 cycles before the next step.
  function automatic void add_abort(string label, int target, int offset, int spread, int prn,
                                    int gap, grant_e grant = GRANT_HIGH);
    add_corr(label, IN_KEEP, 0, 0, CS_KEEP, prn, gap, grant);
    plan[$].kind   = STEP_ABORT;
    plan[$].target = target;
    plan[$].offset = offset + rand_range(0, spread);
    plan[$].hold   = rand_range(5, 600);
  endfunction

  function automatic void prepare_input(step_t s);
    case (s.stim)
      IN_RANDOM:        fill_random(REP_MAX);
      IN_SMALL:         fill_random(63);
      IN_CONST:         fill_const(s.re, s.im);
      IN_ALTERNATING:   fill_alternating(s.re, s.im);
      IN_IMPULSE:       fill_impulse(rand_range(0, NPT - 1), s.re, s.im);
      IN_MAX_MAGNITUDE: fill_max_magnitude();
      IN_REPLAY:        fill_replay(ga_mdl_g2_for_prn(s.prn), rand_range(0, NPT - 1), $urandom());
      IN_P10_EDGE:      fill_p10_edge(s.re, s.im);
      default:          ;
    endcase
    case (s.cs)
      CS_CODE: begin
        spectrum_from_code(ga_mdl_g2_for_prn(s.prn));
        spectrum_is_code = 1'b1;
      end
      CS_RANDOM: begin
        spectrum_random(GA_CS_MAX);
        spectrum_is_code = 1'b0;
      end
      CS_UNIT: begin
        spectrum_unit();
        spectrum_is_code = 1'b0;
      end
      CS_ENGINE: spectrum_is_code = 1'b1;
      default:   ;
    endcase
    model_corr(spectrum_is_code);
  endfunction

  task automatic run_plan();
    longint cycles;
    foreach (plan[i]) begin
      step_t s = plan[i];
      rep_gap_pct    = s.gap;
      code_gap_pct   = s.gap;
      stream_latency = (s.gap > 0) ? rand_range(1, 6) : 2;
      cycles         = 0;
      case (s.kind)
        STEP_CORR: begin
          prepare_input(s);
          if (s.stim == IN_P10_EDGE) begin
            $display("corr  %-28s model P10 shift %0d", s.label, ga_mdl_fft_shift(10));
            void'(expect_that(
                ga_mdl_fft_shift(10) == 3,
                $sformatf(
                    "%s: model P10 shift %0d, expected 3", s.label, ga_mdl_fft_shift(10))
            ));
          end
          run_corr(s.label, s.grant, s.hold, s.bound, cycles);
        end
        STEP_CODE:
        run_code(s.label, s.prn, s.stim == IN_CHIP_PATTERN ? s.re : -1, cycles);
        default: begin
          if (s.target >= 32) begin
            load_chips(ga_mdl_g2_for_prn(s.prn));
            ga_mdl_code_program(ga_mdl_g2_for_prn(s.prn));
          end
          abort_run(s.label, s.target, s.offset, s.hold, s.grant);
        end
      endcase
      if (s.budget > 0) begin
        $display("cycles  %s  %0d, limit %0d", s.label, cycles, s.budget);
        void'(expect_that(
            cycles <= s.budget,
            $sformatf(
                "%s took %0d cycles, limit %0d", s.label, cycles, s.budget)
        ));
      end
    end
  endtask

  function automatic void plan_corr();
    add_corr("random, PRN 1 spectrum", IN_RANDOM, 0, 0, CS_CODE, 1, 0);
    add_corr("zero, random spectrum", IN_CONST, 0, 0, CS_RANDOM, 0, 20);
    add_corr("DC, PRN 7 spectrum", IN_CONST, 6141, -6141, CS_CODE, 7, 30, GRANT_LATE, 700);
    add_corr("impulse, random spectrum", IN_IMPULSE, -8685, 3, CS_RANDOM, 0, 0);
    add_corr("alternating, PRN 19", IN_ALTERNATING, 8685, 0, CS_CODE, 19, 0, GRANT_TOGGLE);
    add_corr("alternating, random spectrum", IN_ALTERNATING, -6141, 6141, CS_RANDOM, 0, 40);
    add_corr("small, random spectrum", IN_SMALL, 0, 0, CS_RANDOM, 0, 50, GRANT_LATE, 3);
    add_corr("replay of PRN 24", IN_REPLAY, 0, 0, CS_CODE, 24, 10, GRANT_LATE, 2500);
    add_corr("negative DC, random spectrum", IN_CONST, -6141, -6141, CS_RANDOM, 0, 0);
  endfunction

  function automatic void plan_code();
    add_code("PRN 1", 1, 0);
    add_code("PRN 2", 2, 25);
    add_corr("random, engine PRN 2", IN_RANDOM, 0, 0, CS_ENGINE, 2, 0);
    add_code("PRN 17", 17, 0);
    add_code("PRN 31", 31, 50);
    add_code("PRN 32", 32, 10);
    add_corr("replay, engine PRN 32", IN_REPLAY, 0, 0, CS_ENGINE, 32, 0);
  endfunction

  function automatic void plan_inverse();
    add_corr("random", IN_RANDOM, 0, 0, CS_UNIT, 0, 0, GRANT_HIGH, 0, 1'b1);
    add_corr("random", IN_RANDOM, 0, 0, CS_KEEP, 0, 0, GRANT_HIGH, 0, 1'b1);
    add_corr("magnitude 8685, random phase", IN_MAX_MAGNITUDE, 0, 0, CS_KEEP, 0, 0, GRANT_HIGH, 0,
             1'b1);
    add_corr("alternating 8685", IN_ALTERNATING, 8685, 0, CS_KEEP, 0, 0, GRANT_HIGH, 0, 1'b1);
    add_corr("alternating 6141", IN_ALTERNATING, 6141, -6141, CS_KEEP, 0, 0, GRANT_HIGH, 0, 1'b1);
    add_corr("DC -6141", IN_CONST, -6141, -6141, CS_KEEP, 0, 0, GRANT_HIGH, 0, 1'b1);
    add_corr("impulse -8685", IN_IMPULSE, -8685, 0, CS_KEEP, 0, 0, GRANT_HIGH, 0, 1'b1);
    add_corr("small", IN_SMALL, 0, 0, CS_KEEP, 0, 0, GRANT_HIGH, 0, 1'b1);
    add_corr("zero", IN_CONST, 0, 0, CS_KEEP, 0, 0, GRANT_HIGH, 0, 1'b1);
  endfunction

  // Gapless streams, replay latency 2 and the grant held high.
  function automatic void plan_cycles();
    add_code("code program PRN 5", 5, 0, CODE_BUDGET);
    add_corr("correlation program", IN_RANDOM, 0, 0, CS_ENGINE, 5, 0, GRANT_HIGH, 0, 1'b0,
             CORR_BUDGET);
  endfunction

  function automatic void plan_abort();
    add_corr("random before aborts", IN_RANDOM, 0, 0, CS_CODE, 3, 20);
    add_abort("abort after start", 0, 0, 0, 3, 20);
    add_corr("random after start abort", IN_KEEP, 0, 0, CS_KEEP, 3, 0);
    add_abort("abort in P0", 0, 300, 200, 3, 20);
    add_corr("random after P0 abort", IN_KEEP, 0, 0, CS_KEEP, 3, 20);
    add_abort("abort in P6", 6, 500, 200, 3, 20);
    add_corr("random after P6 abort", IN_KEEP, 0, 0, CS_KEEP, 3, 0);
    add_abort("abort in P10", 10, 1200, 200, 3, 0);
    add_corr("random after P10 abort", IN_KEEP, 0, 0, CS_KEEP, 3, 0);
    add_abort("abort at the end of P19", 19, 990, 60, 3, 0);
    add_corr("random after P19 abort", IN_KEEP, 0, 0, CS_KEEP, 3, 0);
    add_abort("abort in P20", 20, 400, 200, 3, 0);
    add_corr("random after P20 abort", IN_KEEP, 0, 0, CS_KEEP, 3, 0);
    add_abort("abort at the last P20 beats", 20, 1018, 5, 3, 0);
    add_corr("random after late P20 abort", IN_KEEP, 0, 0, CS_KEEP, 3, 0);
    add_abort("abort waiting for grant", 20, 200, 200, 3, 0, GRANT_LATE);
    add_corr("random after grant abort", IN_KEEP, 0, 0, CS_KEEP, 3, 0);
    add_abort("abort in code load", 32, 400, 200, 9, 20);
    add_code("PRN 9 after load abort", 9, 20);
    add_abort("abort in code stage 5", 37, 300, 400, 9, 0);
    add_code("PRN 9 after stage 5 abort", 9, 0);
    add_abort("abort in code stage 11", 43, 300, 200, 9, 0);
    add_code("PRN 9 after stage 11 abort", 9, 0);
    add_corr("random, engine PRN 9", IN_RANDOM, 0, 0, CS_ENGINE, 9, 0);
  endfunction

  function automatic void plan_p10_shift();
    add_corr("P10 edge, PRN 1 spectrum", IN_P10_EDGE, 1, 0, CS_CODE, 1, 0);
    add_corr("P10 edge negated, random", IN_P10_EDGE, -1, 3, CS_RANDOM, 0, 30, GRANT_LATE, 400);
    add_corr("P10 edge offset 4, unit", IN_P10_EDGE, 1, 5, CS_UNIT, 0, 0);
    add_corr("P10 edge offset 6, PRN 20", IN_P10_EDGE, -1, 6, CS_CODE, 20, 10);
  endfunction

  // Each clipped spectrum is then used by a correlation program.
  function automatic void plan_code_clip();
    add_code_chips("chips all 0", 0, 0);
    add_corr("random, engine chips all 0", IN_RANDOM, 0, 0, CS_ENGINE, 0, 0);
    add_code_chips("chips all 1", 1, 20);
    add_corr("DC, engine chips all 1", IN_CONST, 6141, -6141, CS_ENGINE, 0, 0);
    add_code_chips("chips alternating from 0", 2, 0);
    add_corr("alternating, engine chips", IN_ALTERNATING, -8685, 0, CS_ENGINE, 0, 10);
    add_code_chips("chips alternating from 1", 3, 40);
    add_corr("random, engine chips from 1", IN_RANDOM, 0, 0, CS_ENGINE, 0, 0);
    add_code("PRN 6 after the patterns", 6, 0);
    add_corr("replay, engine PRN 6", IN_REPLAY, 0, 0, CS_ENGINE, 6, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fft_corr";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s  seed %0d", test_name, seed);

    ga_mdl_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    case (test_name)
      "fft_corr":      plan_corr();
      "fft_code":      plan_code();
      "fft_inverse":   plan_inverse();
      "fft_cycles":    plan_cycles();
      "fft_abort":     plan_abort();
      "fft_p10_shift": plan_p10_shift();
      "fft_code_clip": plan_code_clip();
      default:         report($sformatf("unknown test %s", test_name));
    endcase
    run_plan();
    repeat (10) @(posedge clk);
    finish_test();
  end

endmodule
