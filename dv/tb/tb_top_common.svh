// =============================================================================
// tb_top_common.svh : clock, sample bus and checks of both tops
// =============================================================================

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
// verilog_format: off
localparam real    CLK_HALF_NS    = 7.635;
localparam real    DRIVE_DELAY    = 1.0;
localparam real    FS_PORT        = 16.368e6;
localparam real    FS_CAP         = 2.048e6;
localparam real    TWO_32         = 4294967296.0;
localparam integer HIST_AW        = 22;
localparam integer HIST_SIZE      = 1 << HIST_AW;
localparam integer APB_WAIT_LIMIT = 64;
localparam integer TAG_SLACK      = 8;
localparam integer RES_WAIT_MAX   = 4;

// sample bus patterns
localparam integer FE_OFF         = 0;
localparam integer FE_NOMINAL     = 1;
localparam integer FE_EVERY       = 2;
localparam integer FE_RANDOM      = 3;
// verilog_format: on

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
// A private xorshift keeps every draw independent of the simulator's own
// generator, so a seed gives the same stimulus on any Verilator build.
class tb_rng;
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
endclass

// -----------------------------------------------------------------------------
// Clock, reset and requester ports
// -----------------------------------------------------------------------------
// The completer outputs (prdata, pready, pslverr, irq) are declared by each
// top with its instances.
logic        clk = 1'b0;
logic        rst_n = 1'b1;
logic        fe_valid = 1'b0;
logic [ 1:0] fe_i = 2'd0;
logic [ 1:0] fe_q = 2'd0;
logic [47:0] fe_count = 48'd0;
logic [11:0] paddr = 12'd0;
logic        psel = 1'b0;
logic        penable = 1'b0;
logic        pwrite = 1'b0;
logic [31:0] pwdata = 32'd0;

always #(CLK_HALF_NS) clk = ~clk;

// Power-on reset falls 1 ns after time zero, so flops reset by rst_n see
// an edge before the first clock.
initial #(DRIVE_DELAY) rst_n = 1'b0;

// -----------------------------------------------------------------------------
// Test state and checks
// -----------------------------------------------------------------------------
string       test_name;
int unsigned test_seed;
tb_rng       rng;
tb_rng       drv_rng;
longint      cycle = 0;
longint      cycle_limit = 1_000_000;
int          check_count = 0;
int          error_count = 0;

function automatic void start_test(string default_test);
  if (!$value$plusargs("test=%s", test_name)) test_name = default_test;
  if (!$value$plusargs("seed=%d", test_seed)) test_seed = 1;
  rng = new(test_seed);
  drv_rng = new(test_seed ^ 32'h5A5A_0F0F);
  $display("TB start  test %s  seed %0d", test_name, test_seed);
  ga_mdl_reset();
endfunction

task automatic finish_test();
  bit pass = error_count == 0 && check_count > 0;
  $display("TB %s  test %s  seed %0d  checks %0d  errors %0d  cycles %0d", pass ? "PASS" : "FAIL",
           test_name, test_seed, check_count, error_count, cycle);
  if (check_count == 0) $display("ERROR  no checks were made");
  if (pass) $finish;
  else $fatal(1, "FAIL %s", test_name);
endtask

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle >= cycle_limit) begin
    error_count++;
    $display("ERROR  cycle %0d  watchdog expired", cycle);
    finish_test();
  end
end

// -----------------------------------------------------------------------------
// Sample bus driver and history
// -----------------------------------------------------------------------------
// Between samples the bus carries random values, so a sample taken without
// fe_valid or a count taken from a later sample shows up in the results.
int          fe_mode = FE_OFF;
int          fe_duty = 100;
int          fe_slot = 0;
logic [47:0] fe_next = 48'd0;
logic [47:0] fe_first = 48'd0;
logic [ 3:0] history          [HIST_SIZE];

always @(posedge clk) begin
  bit take;
  int value;
  case (fe_mode)
    FE_NOMINAL: begin
      take = fe_slot == 3;
      fe_slot = (fe_slot + 1) % 4;
    end
    FE_EVERY:  take = 1'b1;
    FE_RANDOM: take = drv_rng.range(0, 99) < fe_duty;
    default:   take = 1'b0;
  endcase

  if (take) begin
    value = ga_sig_next();
    history[fe_next[HIST_AW-1:0]] = value[3:0];
    fe_valid <= 1'b1;
    fe_i <= value[3:2];
    fe_q <= value[1:0];
    fe_count <= fe_next;
    fe_next = fe_next + 48'd1;
  end else begin
    fe_valid <= 1'b0;
    fe_i <= drv_rng.next() % 4;
    fe_q <= drv_rng.next() % 4;
    fe_count <= {drv_rng.next(), drv_rng.next()} & 48'hFFFF_FFFF_FFFF;
  end
end

// -----------------------------------------------------------------------------
// Jobs and results
// -----------------------------------------------------------------------------
typedef struct {
  int          prn;
  int          g2;
  logic [31:0] dopp;
  int          bin_count;
  int          len;
  int          thresh;
  bit          capture;
  bit          check_tag;
  longint      fe_at_push;
  longint      cycle_at_push;
  real         truth_phase;
  real         truth_doppler;
  int          truth_bin;
} job_t;

typedef struct {
  logic [31:0] info;
  logic [31:0] phase;
  logic [31:0] peak1;
  logic [31:0] peak2;
  logic [31:0] tag_lo;
  logic [31:0] tag_hi;
  longint      cycle;
} res_t;
