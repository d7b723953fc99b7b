// =============================================================================
// tb_trk_env.svh : drivers, monitors and scoreboard of the tracking bank
// =============================================================================

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
// verilog_format: off
localparam real    FS_HZ          = 16.368e6;
localparam real    CHIP_HZ        = 1.023e6;
localparam real    L1_HZ          = 1575.42e6;
localparam real    IF_HZ          = 4.1304e6;
localparam real    TWO_32         = 4294967296.0;
localparam integer SMP_PER_MS     = 16368;
localparam integer CMD_LEAD       = 4096;
localparam integer CMD_MARGIN     = 768;
localparam integer APB_WAIT_LIMIT = 256;
localparam integer SLOW_WAIT_MAX  = 6;
localparam integer COEF_WAIT_MAX  = 210;
localparam integer QUIET_CYCLES   = 20000;
localparam integer BUSY_LIMIT     = 400;
localparam integer WORDS          = 8;
localparam integer CMD_TAKE_MAX   = 200;

// sample bus patterns
localparam integer FE_OFF         = 0;
localparam integer FE_NOMINAL     = 1;
localparam integer FE_RANDOM      = 2;
localparam integer FE_BURST       = 3;
// verilog_format: on

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
// A private xorshift keeps every draw independent of the simulator's own
// generator, so a seed gives the same stimulus on any Verilator build.
class trk_rng;
  longint unsigned state;

  function new(int unsigned seed);
    state = 64'h9E37_79B9_7F4A_7C15 ^ {32'd0, seed};
    if (state == 0) state = 1;
    repeat (4) void'(next());
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  function int range(int lo, int hi);
    return lo + int'(next() % (hi - lo + 1));
  endfunction

  function real uniform(real lo, real hi);
    return lo + (hi - lo) * real'(next()) / TWO_32;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Test state and checks
// -----------------------------------------------------------------------------
string       test_name;
int unsigned test_seed = 1;
trk_rng      rng;
trk_rng      drv_rng;
longint      cycle = 0;
longint      cycle_limit = 2_000_000;
int          check_count = 0;
int          error_count = 0;
chandle      model = null;
bit          mon_on = 1'b0;

function automatic void start_test(string default_test);
  if (!$value$plusargs("test=%s", test_name)) test_name = default_test;
  if (!$value$plusargs("seed=%d", test_seed)) test_seed = 1;
  rng = new(test_seed);
  drv_rng = new(test_seed ^ 32'h5A5A_0F0F);
  $display("TB start  test %s  seed %0d", test_name, test_seed);
endfunction

function automatic void tb_error(string what);
  error_count++;
  $display("ERROR  cycle %0d  %s", cycle, what);
endfunction

function automatic void tb_check(bit ok, string what);
  check_count++;
  if (!ok) tb_error(what);
endfunction

task automatic finish_test();
  bit pass = error_count == 0 && check_count > 0;
  $display("TB %s  test %s  seed %0d  checks %0d  errors %0d  cycles %0d", pass ? "PASS" : "FAIL",
           test_name, test_seed, check_count, error_count, cycle);
  if (check_count == 0) $display("ERROR  no checks were made");
  if (pass) $finish;
  else $fatal(1, "FAIL %s", test_name);
endtask

// Cycle watchdog
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle >= cycle_limit) begin
    tb_error($sformatf("watchdog expired after %0d cycles", cycle_limit));
    finish_test();
  end
end

// -----------------------------------------------------------------------------
// Sample driver
// -----------------------------------------------------------------------------
// Between samples the bus carries random values, so a sample taken without
// fe_valid shows up as a mismatch against the model.
chandle        gen = null;
longint        gen_base = 0;
int            fe_mode = FE_OFF;
int            fe_duty = 22;
int            fe_phase = 0;
logic   [47:0] fe_next = 48'd0;

always @(posedge clk) begin
  bit take;
  int sample_i;
  int sample_q;
  case (fe_mode)
    FE_NOMINAL: begin
      take = fe_phase == 3;
      fe_phase = (fe_phase + 1) % 4;
    end
    FE_RANDOM: take = drv_rng.range(0, 99) < fe_duty;
    FE_BURST: begin
      take = fe_phase < 16;
      fe_phase = (fe_phase + 1) % 64;
    end
    default:   take = 1'b0;
  endcase

  if (take && gen != null) begin
    trk_sig_next(gen, sample_i, sample_q);
    fe_valid <= 1'b1;
    fe_i     <= sample_i[1:0];
    fe_q     <= sample_q[1:0];
    fe_count <= fe_next;
    fe_next = fe_next + 48'd1;
  end else begin
    fe_valid <= 1'b0;
    fe_i     <= 2'(drv_rng.next());
    fe_q     <= 2'(drv_rng.next());
    fe_count <= {16'(drv_rng.next()), drv_rng.next()};
  end
end

// -----------------------------------------------------------------------------
// Port monitor and model feed
// -----------------------------------------------------------------------------
// Runs at the falling edge, so it sees what the next rising edge takes. The
// sample of a cycle goes to the model before a write of the same cycle,
// because the write takes effect on that edge and the sample sees the
// registers from before it.
bit            bank_on = 1'b0;
bit            block0_pending = 1'b0;
longint        block0 = -1;
longint        last_count = -1;
longint        cmd_write_lc = -1;
longint        cmd_write_next = 0;
bit            cmd_busy_ok = 1'b0;
longint        cmd_taken_cycle = -1;
int            cmd_busy_seen = 0;

always @(negedge clk) begin
  longint      count_prior;
  longint      count_now;
  int          expect_err;
  int          blocks_before;
  logic [31:0] data;
  count_prior = last_count;
  count_now   = last_count;

  if (mon_on && fe_valid) begin
    blocks_before = trk_model_blocks(model);
    trk_model_sample(model, int'(fe_i), int'(fe_q), fe_count);
    if (trk_model_blocks(model) != blocks_before) block_done();
    if (bank_on) begin
      if (block0_pending) begin
        block0 = longint'(fe_count);
        block0_pending = 1'b0;
      end
      count_now = longint'(fe_count);
    end
  end

  if (mon_on && psel && penable && pready && pwrite) begin
    // A CMD refused within the take time of the last one taken is a CMD_BUSY
    // refusal, which the model cannot time. The model is given it as OP 0,
    // which it refuses in the same way.
    data = pwdata;
    if (paddr == GA_TRK_R_CMD && cmd_busy_ok && pslverr && cycle - cmd_taken_cycle <= CMD_TAKE_MAX)
    begin
      data[1:0] = 2'd0;
      cmd_busy_seen++;
    end
    expect_err = trk_model_write(model, int'(paddr), data, count_prior);
    if (paddr == GA_TRK_R_CMD && !pslverr) cmd_taken_cycle = cycle;
    tb_check(pslverr == (expect_err != 0), $sformatf(
             "write of 0x%08h to 0x%04h: pslverr %0d, model %0d", pwdata, paddr, pslverr, expect_err
             ));
    case (paddr)
      GA_TRK_R_CTRL: begin
        if (pwdata[0] && !bank_on) begin
          block0_pending = 1'b1;
          count_now = -1;
        end
        bank_on = pwdata[0];
      end
      GA_TRK_R_CMD: begin
        cmd_write_lc   = count_prior;
        cmd_write_next = longint'(fe_next);
      end
      default: ;
    endcase
  end

  last_count = count_now;
end

// -----------------------------------------------------------------------------
// Control row 0 monitor
// -----------------------------------------------------------------------------
// The model makes NCO words in channel order per block, but the DUT writes
// a START's words whenever it takes the command, so words are matched per
// channel against the model's stream.
typedef struct {
  int unsigned carr;
  int unsigned code;
} words_t;

words_t word_q     [GA_TRK_CHANNELS][$];
longint word_block [GA_TRK_CHANNELS][$];
longint word_seen = 0;
longint blocks_seen = 0;
longint rule_checks = 0;

// words the DUT writes while the model holds an overrun block's entries
bit     words_hold = 1'b0;
int     held_chan  [$];
words_t held_words [$];

// words the DUT writes in a window of a register write under test
bit     word_hold = 1'b0;

function automatic void words_pull();
  int          chan;
  int unsigned carr;
  int unsigned code;
  while (trk_model_words_pop(
      model, chan, carr, code
  ) != 0) begin
    if (chan < 0 || chan >= GA_TRK_CHANNELS) begin
      tb_error($sformatf("model words for channel %0d", chan));
    end else begin
      word_q[chan].push_back('{carr, code});
      word_block[chan].push_back(blocks_seen);
    end
  end
endfunction

function automatic void words_clear();
  for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
    word_q[c].delete();
    word_block[c].delete();
  end
endfunction

// Update rule. The words of an integration that ends in block n are used
// from block n + 1 on, so the DUT must have written them before block n + 2
// is complete, or block n + 1 would still be in the correlator (an overrun).
function automatic void block_done();
  blocks_seen++;
  if (word_hold) return;
  words_pull();
  for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
    if (word_block[c].size() != 0 && word_block[c][0] == blocks_seen - 2)
      tb_error($sformatf(
               "channel %0d NCO words made at block completion %0d not written by completion %0d",
               c,
               word_block[c][0],
               blocks_seen
               ));
    rule_checks++;
  end
endfunction

function automatic void words_compare(int chan, words_t seen);
  words_t want = word_q[chan].pop_front();
  void'(word_block[chan].pop_front());
  tb_check(seen == want, $sformatf(
           "channel %0d NCO words: expected carr 0x%08h code 0x%08h, seen 0x%08h 0x%08h",
           chan,
           want.carr,
           want.code,
           seen.carr,
           seen.code
           ));
endfunction

always @(negedge clk) begin
  int     chan;
  words_t seen;
  if (mon_on && u_dut.u_ctl_ram.ram_en && u_dut.u_ctl_ram.ram_we &&
      u_dut.u_ctl_ram.ram_addr[1:0] == 2'd0) begin
    chan = int'(u_dut.u_ctl_ram.ram_addr[7:2]);
    seen.carr = u_dut.u_ctl_ram.ram_wdata[31:0];
    seen.code = u_dut.u_ctl_ram.ram_wdata[63:32];
    if (!word_hold) words_pull();
    word_seen++;
    if (word_hold) begin
      trk_model_seen_words(model, chan, seen.carr, seen.code);
    end else if (chan >= GA_TRK_CHANNELS) begin
      tb_error($sformatf("control row 0 write at address 0x%02h", chan * 4));
    end else if (word_q[chan].size() == 0 && words_hold) begin
      held_chan.push_back(chan);
      held_words.push_back(seen);
    end else if (word_q[chan].size() == 0) begin
      tb_error(
          $sformatf(
          "channel %0d NCO words 0x%08h 0x%08h the model did not make", chan, seen.carr, seen.code
          ));
    end else begin
      words_compare(chan, seen);
    end
  end
end

// -----------------------------------------------------------------------------
// Environment
// -----------------------------------------------------------------------------
typedef struct {
  int             op;
  int             chan;
  longint sample;
  int unsigned    carr;
  int unsigned    code;
  int unsigned    frac;
  int             g2;
  int             len;
  int             bp;
  int             pull;
  int             track;
} cmd_t;

typedef struct {
  int k1, k2, k3, f1, f2, d1, d2;
  int s1, s2, s3, sf1, sf2, sd1, sd2;
  int spacing, fll_2q, lock_shift, cos_thr, lock_n, lost_n, pwr_thr;
} coef_t;

class trk_env;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function void check(bit ok, string what);
    tb_check(ok, what);
  endfunction

  function void check_eq(string what, longint seen, longint expected);
    tb_check(seen == expected, $sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  function void note(string what);
    $display("NOTE   cycle %0d  %s", cycle, what);
  endfunction

  task fail_now(string what);
    tb_error(what);
    finish_test();
  endtask

  // ---------------------------------------------------------------------------
  // Drive timing and reset
  // ---------------------------------------------------------------------------
  // Inputs change 1 ns after the edge, so the block takes them on the next one.
  task drive_edge();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  task wait_cycles(longint count);
    apb_close();
    repeat (count) @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  // The model starts with the block, so it is made while rst_n is low.
  task reset_dut(int cycles);
    drive_edge();
    rst_n = 1'b0;
    if (model != null) trk_model_free(model);
    model = trk_model_new(1);
    bank_on = 1'b0;
    last_count = -1;
    block0 = -1;
    repeat (cycles) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    mon_on = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // APB3 requester
  // ---------------------------------------------------------------------------
  int apb_idle_max = 3;

  function bit is_slow_read(logic [13:0] addr);
    return addr == GA_TRK_R_RPT_LO || addr == GA_TRK_R_RPT_HI ||
        (addr >= GA_TRK_R_MEAS && addr < 14'h1600 && addr[1:0] == 2'b00);
  endfunction

  function bit is_coef(logic [13:0] addr);
    return addr >= GA_TRK_R_COEF && addr < 14'h180 && addr[1:0] == 2'b00;
  endfunction

  // A transfer ends on the edge after its last access cycle. The requester
  // returns just before that edge and leaves the bus driven, so the next
  // transfer can follow with no idle cycle. Anything that waits on the clock
  // calls apb_close first, or the completer would see a second access.
  bit apb_open = 1'b0;

  task apb_idle_bus();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = drv_rng.next() % 2;
    paddr = 14'(drv_rng.next());
    pwdata = drv_rng.next();
  endtask

  task apb_close();
    if (apb_open) begin
      drive_edge();
      apb_idle_bus();
      apb_open = 1'b0;
    end
  endtask

  task apb_access(input bit write, input logic [13:0] addr, input logic [31:0] wdata,
                  output logic [31:0] rdata, output bit err);
    int waits = 0;
    int idle = drv_rng.range(0, apb_idle_max);

    // idle cycles, none after an open transfer if idle is 0
    if (apb_open) begin
      drive_edge();
      apb_open = 1'b0;
      if (idle > 0) begin
        apb_idle_bus();
        repeat (idle) drive_edge();
      end
    end else begin
      repeat (idle) drive_edge();
      drive_edge();
    end

    // setup and access phases
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : drv_rng.next();
    drive_edge();
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (pready) break;
      waits++;
      if (waits > APB_WAIT_LIMIT) fail_now($sformatf("APB access to 0x%04h never completed", addr));
    end
    rdata = prdata;
    err = pslverr;
    apb_open = 1'b1;

    if (!write && is_slow_read(addr))
      check(waits <= SLOW_WAIT_MAX, $sformatf("read of 0x%04h took %0d wait states", addr, waits));
    else if (is_coef(addr))
      check(waits <= COEF_WAIT_MAX && (write || waits >= 2),
            $sformatf("COEF access to 0x%04h took %0d wait states", addr, waits));
    else check(waits == 0, $sformatf("access to 0x%04h took %0d wait states", addr, waits));
  endtask

  task apb_write(input logic [13:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused, err);
  endtask

  task apb_read(input logic [13:0] addr, output logic [31:0] data, output bit err);
    apb_access(1'b0, addr, 32'd0, data, err);
  endtask

  // Accesses that must not be refused
  task reg_write(input logic [13:0] addr, input logic [31:0] data);
    bit err;
    apb_write(addr, data, err);
    check(!err, $sformatf("write of 0x%08h to 0x%04h gave pslverr", data, addr));
  endtask

  task reg_read(input logic [13:0] addr, output logic [31:0] data);
    bit err;
    apb_read(addr, data, err);
    check(!err, $sformatf("read of 0x%04h gave pslverr", addr));
  endtask

  // ---------------------------------------------------------------------------
  // Set-up helpers
  // ---------------------------------------------------------------------------
  function logic [31:0] carrier_word(real hz);
    return 32'(longint'($floor(hz / FS_HZ * TWO_32 + 0.5)));
  endfunction

  function logic [31:0] code_word(real doppler_hz);
    return 32'(longint'($floor(268435456.0 * (1.0 + doppler_hz / L1_HZ) + 0.5)));
  endfunction

  // G2 state of chip 0 for a PRN, from the G2 delays of IS-GPS-200. Bit i-1
  // of the word is stage i, as in the acquisition engine.
  // verilog_format: off
  function int g2_for_prn(int prn);
    int delay[32] = '{  5,   6,   7,   8,  17,  18, 139, 140, 141, 251, 252, 254, 255, 256, 257, 258,
                      469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862};
    logic [9:0] g = 10'h3FF;
    for (int i = 0; i < GA_TRK_CODE_LEN - delay[prn-1]; i++)
      g = {g[8:0], g[1] ^ g[2] ^ g[5] ^ g[7] ^ g[8] ^ g[9]};
    return int'(g);
  endfunction
  // verilog_format: on

  // Example sets, in the field order of coef_t
  // verilog_format: off
  function coef_t coef_example(int index);
    case (index)
      //        K1     K2     K3     F1     F2     D1     D2    S1 S2 S3 SF1 SF2 SD1 SD2 SP 2Q LS COS LOCK LOST PWR
      0: return '{50405, 38741, 0,     41984, 0,     56005, 47828, 2, 7, 0,  2,  0,  4,  11, 16, 1, 3, 154, 20,  100, 11};
      1: return '{48165, 54029, 60105, 0,     0,     33603, 45915, 2, 9, 15, 0,  0,  4,  13, 8,  0, 3, 154, 50,  200, 11};
      2: return '{51376, 38420, 56988, 44804, 38262, 44804, 38262, 3, 6, 9,  4,  7,  6,  11, 16, 1, 2, 154, 5,   10,  625};
      default:
         return '{64220, 60032, 55653, 0,     0,     33603, 57394, 4, 8, 11, 0,  0,  6,  13, 8,  0, 2, 154, 10,  20,  625};
    endcase
  endfunction
  // verilog_format: on

  function logic [31:0] coef_word(coef_t k, int word);
    case (word)
      0: return {16'(k.k2), 16'(k.k1)};
      1: return {16'(k.f1), 16'(k.k3)};
      2: return {16'(k.d1), 16'(k.f2)};
      3: return {1'b0, 3'(k.lock_shift), 3'd0, 1'(k.fll_2q), 3'd0, 5'(k.spacing), 16'(k.d2)};
      4: return {2'd0, 5'(k.sd1), 5'(k.sf2), 5'(k.sf1), 5'(k.s3), 5'(k.s2), 5'(k.s1)};
      5: return {8'(k.lost_n), 8'(k.lock_n), 8'(k.cos_thr), 3'd0, 5'(k.sd2)};
      6: return {16'd0, 16'(k.pwr_thr)};
      default: return 32'd0;
    endcase
  endfunction

  task coef_write(int set, coef_t k);
    for (int w = 0; w < WORDS; w++)
      reg_write(GA_TRK_R_COEF + 14'(32 * set + 4 * w), coef_word(k, w));
  endtask

  task coef_examples();
    for (int s = 0; s < 4; s++) coef_write(s, coef_example(s));
  endtask

  task bank_enable(bit on);
    reg_write(GA_TRK_R_CTRL, {31'd0, on});
  endtask

  // Starts a fresh generator whose sample 0 goes out next.
  task gen_begin(longint unsigned seed);
    if (gen != null) trk_sig_free(gen);
    gen = trk_sig_new(seed, IF_HZ);
    gen_base = longint'(fe_next);
  endtask

  // Code phase at generator sample 0 that puts an epoch a quarter sample
  // before count, so the replica's first epoch at or after it is at count.
  function real code_phase_for(real doppler_hz, longint count);
    real rate = CHIP_HZ * (1.0 + doppler_hz / L1_HZ) / FS_HZ;
    real chips = -(real'(count - gen_base) - 0.25) * rate;
    return chips - 1023.0 * $floor(chips / 1023.0);
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  longint cmd_count = 0;

  function logic [31:0] cmd_param(cmd_t c);
    return {2'd0, 2'(c.track), 2'd0, 2'(c.pull), 3'd0, 5'(c.bp), 1'd0, 3'(c.len), 2'd0, 10'(c.g2)};
  endfunction

  task cmd_stage(cmd_t c);
    reg_write(GA_TRK_R_CMD_SMP_LO, c.sample[31:0]);
    reg_write(GA_TRK_R_CMD_SMP_HI, {16'd0, c.sample[47:32]});
    reg_write(GA_TRK_R_CMD_CARR, c.carr);
    reg_write(GA_TRK_R_CMD_CODE, c.code);
    reg_write(GA_TRK_R_CMD_FRAC, c.frac);
    reg_write(GA_TRK_R_CMD_PARAM, cmd_param(c));
  endtask

  task wait_not_busy();
    logic [31:0] status;
    longint start = cycle;
    forever begin
      reg_read(GA_TRK_R_STATUS, status);
      if (!status[2]) break;
      if (cycle - start > BUSY_LIMIT) fail_now("STATUS.CMD_BUSY stayed set");
    end
  endtask

  // Write of CMD after STATUS.CMD_BUSY reads clear. The monitor has checked
  // pslverr against the model by the time this returns.
  task cmd_write(int op, int chan, output bit err);
    wait_not_busy();
    apb_write(GA_TRK_R_CMD, {18'd0, 6'(chan), 6'd0, 2'(op)}, err);
    apb_close();
    cmd_count++;
  endtask

  // Issue of a command that must be taken and in time
  task cmd_issue(cmd_t c);
    bit err;
    cmd_stage(c);
    cmd_write(c.op, c.chan, err);
    check(!err, $sformatf("command %0d of channel %0d was refused", c.op, c.chan));
    if (cmd_write_lc >= 0)
      check(c.sample >= cmd_write_lc + CMD_LEAD, $sformatf(
            "command of channel %0d at 0x%0h is not in time (last sample 0x%0h)",
            c.chan,
            c.sample,
            cmd_write_lc
            ));
    else
      check(c.sample >= cmd_write_next, $sformatf(
            "command of channel %0d at 0x%0h is before block 0", c.chan, c.sample));
  endtask

  function longint lead_count();
    return longint'(fe_next) + CMD_LEAD + CMD_MARGIN;
  endfunction

  function cmd_t cmd_plain(int op, int chan, longint sample);
    cmd_t c;
    c.op = op;
    c.chan = chan;
    c.sample = sample;
    c.carr = 32'd0;
    c.code = GA_TRK_CODE_NOM;
    c.frac = 32'd0;
    c.g2 = 0;
    c.len = 0;
    c.bp = 0;
    c.pull = 0;
    c.track = 1;
    return c;
  endfunction

  // START of a channel on signal k of the generator, as a handover gives it
  task start_on_signal(int chan, int k, longint min_count, real dopp_err, real code_err, int len,
                       int bp, int pull, int track, output longint sample);
    longint unsigned n_start;
    int unsigned frac, carr, code;
    int   g2;
    cmd_t c;
    trk_sig_start(gen, k, longint'(min_count - gen_base), dopp_err, code_err, n_start, frac, carr,
                  code, g2);
    c = cmd_plain(GA_TRK_OP_START, chan, gen_base + longint'(n_start));
    c.carr = carr;
    c.code = code;
    c.frac = frac;
    c.g2 = g2;
    c.len = len;
    c.bp = bp;
    c.pull = pull;
    c.track = track;
    cmd_issue(c);
    sample = c.sample;
  endtask

  // START on a PRN with no signal, from words the testbench makes
  task start_blind(int chan, int prn, real doppler_hz, longint sample, int len, int pull,
                   int track);
    cmd_t c = cmd_plain(GA_TRK_OP_START, chan, sample);
    c.carr = carrier_word(IF_HZ + doppler_hz);
    c.code = code_word(doppler_hz);
    c.frac = rng.next() % c.code;
    c.g2 = g2_for_prn(prn);
    c.len = len;
    c.pull = pull;
    c.track = track;
    cmd_issue(c);
  endtask

  task tic_arm(longint count, int unsigned period);
    reg_write(GA_TRK_R_TIC_PERIOD, period);
    reg_write(GA_TRK_R_TIC_LO, count[31:0]);
    reg_write(GA_TRK_R_TIC_HI, {16'd0, count[47:32]});
  endtask

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  // The model applies RPT_EN when it makes a report, at the point the
  // interface datasheet gives, so every report it makes is expected.
  longint unsigned rpt_expect [$];
  longint          rpt_made        = 0;
  longint          rpt_kept        = 0;
  longint          rpt_seen        = 0;
  longint          rpt_state       = 0;
  longint          drop_expect     = 0;
  bit              trace           = $test$plusargs("trace");

  function void rpt_pull();
    longint unsigned r;
    while (trk_model_report_pop(
        model, r
    ) != 0) begin
      rpt_made++;
      rpt_expect.push_back(r);
      rpt_kept++;
    end
  endfunction

  // The prompt fields go through variables, because Verilator 5.052 formats a
  // cast part-select of a 64-bit argument with the wrong width.
  function string rpt_text(longint unsigned r);
    shortint ip = r[15:0];
    shortint qp = r[31:16];
    int      epoch = int'(r[50:32]);
    int      chan = int'(r[63:58]);
    return $sformatf(
        "ch %0d st %0d rs %0d prompt %0d change %0d epoch %0d ip %0d qp %0d",
        chan,
        r[55:53],
        r[57:56],
        r[52],
        r[51],
        epoch,
        ip,
        qp
    );
  endfunction

  // last state report read per channel
  longint unsigned rpt_last_state [GA_TRK_CHANNELS];
  int              rpt_state_count[GA_TRK_CHANNELS];

  // The seen report is matched with the model's oldest report of its
  // channel. If that is not the oldest report of all, the FIFO order is wrong
  // and one error is counted, so a divergent channel does not take every
  // later comparison with it.
  function void rpt_compare(longint unsigned seen);
    longint unsigned want;
    int              at = -1;
    rpt_pull();
    rpt_seen++;
    if (!seen[GA_TRK_RPT_PROMPT] && seen[63:58] < GA_TRK_CHANNELS) begin
      rpt_last_state[seen[63:58]] = seen;
      rpt_state_count[seen[63:58]]++;
    end
    foreach (rpt_expect[i]) begin
      if (rpt_expect[i][63:58] == seen[63:58]) begin
        at = i;
        break;
      end
    end
    if (at < 0) begin
      tb_error({"report the model did not make: ", rpt_text(seen)});
      return;
    end
    want = rpt_expect[at];
    rpt_expect.delete(at);
    if (!want[GA_TRK_RPT_PROMPT]) rpt_state++;
    if (trace) $display("REPORT %0d  %s  | %s", rpt_seen, rpt_text(seen), rpt_text(want));
    if (at != 0) begin
      string head = rpt_text(rpt_expect[0]);
      tb_error($sformatf(
               "report %0d out of order: %s read ahead of %s", rpt_seen, rpt_text(seen), head));
    end
    check(seen == want, $sformatf(
          "report %0d: expected %s, seen %s", rpt_seen, rpt_text(want), rpt_text(seen)));
  endfunction

  task rpt_read_one();
    logic [31:0] lo, hi;
    reg_read(GA_TRK_R_RPT_LO, lo);
    reg_read(GA_TRK_R_RPT_HI, hi);
    rpt_compare({hi, lo});
  endtask

  // Reads the reports that STATUS counts, so RPT_LO never meets an empty FIFO.
  task rpt_drain();
    logic [31:0] status;
    reg_read(GA_TRK_R_STATUS, status);
    check(status[14:8] <= 7'd64, $sformatf("STATUS.RPT_COUNT %0d above 64", status[14:8]));
    repeat (int'(status[14:8])) rpt_read_one();
  endtask

  // ---------------------------------------------------------------------------
  // Measurement sets
  // ---------------------------------------------------------------------------
  int              meas_chans       [$];
  int unsigned     set_model_seq         = 0;
  longint unsigned set_model_written     = 0;
  int unsigned     set_checked_seq       = 0;
  int              sets_checked          = 0;
  int              sets_torn             = 0;
  int              snaps_checked         = 0;
  int              state_late            = 0;

  function void meas_all();
    meas_chans.delete();
    for (int c = 0; c < GA_TRK_CHANNELS; c++) meas_chans.push_back(c);
  endfunction

  // Steps the model's sets up to seq, which the DUT has shown.
  function bit set_model_to(int unsigned seq);
    int unsigned     s;
    longint unsigned written;
    while (set_model_seq < seq) begin
      if (trk_model_set_pop(model, s, written) == 0) begin
        tb_error($sformatf("SEQ %0d but the model has made sets only up to %0d", seq, set_model_seq
                 ));
        return 1'b0;
      end
      set_model_seq = s;
      set_model_written = written;
    end
    if (set_model_seq != seq) begin
      tb_error($sformatf("SEQ %0d is not one of the model's sets (model at %0d)", seq, set_model_seq
               ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // A read is kept only if SEQ reads the same even value before and after.
  task set_read(int unsigned seq_before);
    logic [31:0] lo, hi, seq_after, word;
    logic [31:0] seen[GA_TRK_CHANNELS][WORDS];
    longint unsigned written;
    int unsigned want;

    reg_read(GA_TRK_R_WRITTEN_LO, lo);
    reg_read(GA_TRK_R_WRITTEN_HI, hi);
    written = {hi, lo};
    foreach (meas_chans[i])
      for (int w = 0; w < WORDS; w++) begin
        reg_read(GA_TRK_R_MEAS + 14'(32 * meas_chans[i] + 4 * w), word);
        seen[meas_chans[i]][w] = word;
      end
    reg_read(GA_TRK_R_SEQ, seq_after);
    if (seq_after != seq_before) begin
      sets_torn++;
      return;
    end
    if (!set_model_to(seq_before)) return;

    check_eq($sformatf("set %0d written vector", seq_before), written, set_model_written);
    foreach (meas_chans[i]) begin
      int c = meas_chans[i];
      for (int w = 0; w < WORDS; w++) begin
        want = trk_model_set_word(model, c, w);
        if (!set_model_written[c] && w == 1 && seen[c][w] != want) begin
          // An unwritten channel shows its state at the read, which can be
          // later than the set. The model's state now is the latest one.
          int unsigned now = trk_model_status(model, c);
          check(seen[c][w] == {13'd0, 3'(now), 16'd0}, $sformatf(
                "set %0d channel %0d word 1: expected 0x%08h (or state %0d), seen 0x%08h",
                seq_before,
                c,
                want,
                now & 7,
                seen[c][w]
                ));
          state_late++;
        end else begin
          check(seen[c][w] == want, $sformatf(
                "set %0d channel %0d word %0d: expected 0x%08h, seen 0x%08h",
                seq_before,
                c,
                w,
                want,
                seen[c][w]
                ));
        end
      end
      if (set_model_written[c]) snaps_checked++;
    end
    set_checked_seq = seq_before;
    sets_checked++;
    $display("SET    seq %0d  written 0x%012h  cycle %0d", seq_before, written, cycle);
  endtask

  task set_poll();
    logic [31:0] seq;
    reg_read(GA_TRK_R_SEQ, seq);
    if (seq[0] || seq == set_checked_seq) return;
    set_read(seq);
  endtask

  // ---------------------------------------------------------------------------
  // Running and checkpoints
  // ---------------------------------------------------------------------------
  bit service_reports = 1'b1;
  bit service_sets = 1'b1;

  // Runs until count samples have gone out, reading reports and sets at
  // random gaps.
  task run_samples(longint count);
    longint target = longint'(fe_next) + count;
    while (longint'(fe_next) < target) begin
      if (service_reports) rpt_drain();
      if (service_sets) set_poll();
      wait_cycles(rng.range(50, 600));
    end
  endtask

  task run_ms(real ms);
    run_samples(longint'(ms * SMP_PER_MS));
  endtask

  // Stops the sample bus and waits until the DUT has processed every
  // complete block, so its state can be compared with the model's.
  int fe_saved;

  task quiesce();
    apb_close();
    fe_saved = fe_mode;
    fe_mode  = FE_OFF;
    wait_cycles(QUIET_CYCLES);
  endtask

  task resume();
    fe_mode = fe_saved;
  endtask

  task checkpoint(string where);
    logic [31:0] value;
    logic [31:0] seq;
    int unsigned want;
    quiesce();
    note({"checkpoint ", where});

    // reports, with the FIFO count against the model before they are read
    rpt_pull();
    reg_read(GA_TRK_R_STATUS, value);
    if (drop_expect == 0 && rpt_expect.size() <= GA_TRK_FIFO_DEPTH)
      check_eq({where, " STATUS.RPT_COUNT"}, value[14:8], rpt_expect.size());
    rpt_drain();
    rpt_pull();
    check(rpt_expect.size() == 0, $sformatf(
          "%s: %0d reports the DUT did not make, first %s",
          where,
          rpt_expect.size(),
          rpt_expect.size() ? rpt_text(
              rpt_expect[0]
          ) : ""
          ));
    rpt_expect.delete();
    reg_read(GA_TRK_R_DROP_COUNT, value);
    check_eq({where, " DROP_COUNT"}, value, drop_expect);

    // bank and channels
    reg_read(GA_TRK_R_STATUS, value);
    check_eq({where, " STATUS"}, value, {31'd0, bank_on});
    for (int c = 0; c < GA_TRK_CHANNELS; c++) begin
      reg_read(GA_TRK_R_CHAN_STS + 14'(4 * c), value);
      want = trk_model_status(model, c);
      check_eq($sformatf("%s CHAN_STATUS %0d", where, c), value, want);
    end
    reg_read(GA_TRK_R_CMD_ERR, value);
    check_eq({where, " CMD_ERR"}, value, trk_model_cmd_err(model));

    // interrupt level and load
    begin
      logic [31:0] causes, enables;
      reg_read(GA_TRK_R_IRQ_STATUS, causes);
      reg_read(GA_TRK_R_IRQ_ENABLE, enables);
      check(!causes[GA_TRK_IRQ_OVR], {where, " IRQ_STATUS.OVR set without an overrun"});
      apb_close();
      @(negedge clk);
      check_eq({where, " irq"}, irq, |(causes[5:0] & enables[5:0]));
    end
    reg_read(GA_TRK_R_LOAD, value);
    check(value[15:0] <= 16'd8192 && value[23:16] <= 8'd128, $sformatf(
          "%s LOAD 0x%08h: BLOCK above 8,192 or UPDATE above 128 cycles", where, value));
    note($sformatf("LOAD.BLOCK %0d  LOAD.UPDATE %0d", value[15:0], value[23:16]));

    // NCO words
    words_pull();
    for (int c = 0; c < GA_TRK_CHANNELS; c++)
      check(word_q[c].size() == 0, $sformatf(
            "%s: channel %0d has %0d NCO word pairs not written", where, c, word_q[c].size()));

    // measurement sets
    reg_read(GA_TRK_R_SEQ, seq);
    check(!seq[0], $sformatf("%s: SEQ %0d odd with the bank quiet", where, seq));
    if (seq != set_checked_seq) set_read(seq);
    begin
      int unsigned s;
      longint unsigned written;
      while (trk_model_set_pop(
          model, s, written
      ) != 0) begin
        tb_error($sformatf("%s: model set %0d not shown by the DUT (SEQ %0d)", where, s, seq));
        set_model_seq = s;
      end
    end

    resume();
  endtask

  // Final checks of every test
  task end_checks();
    checkpoint("end");
    note($sformatf(
         "reports made %0d kept %0d read %0d (state %0d), NCO words %0d",
         rpt_made,
         rpt_kept,
         rpt_seen,
         rpt_state,
         word_seen
         ));
    note($sformatf(
         "sets %0d (torn %0d, snapshots %0d, late states %0d), commands %0d",
         sets_checked,
         sets_torn,
         snaps_checked,
         state_late,
         cmd_count
         ));
    if (gen != null) trk_sig_free(gen);
    gen = null;
  endtask

endclass
