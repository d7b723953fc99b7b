// =============================================================================
// ga_trk_corr_snap.v : exact channel snapshot at the TIC sample
// =============================================================================

module ga_trk_corr_snap (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        snap_clear,
    input  wire        snap_go,
    input  wire        snap_on,
    input  wire [10:0] snap_tic_pos,
    // front state
    input  wire [31:0] snap_carr_word,
    input  wire [31:0] snap_code_word,
    input  wire        snap_f0_valid,
    input  wire [ 6:0] snap_f0_word,
    input  wire [63:0] snap_f0_carr,
    input  wire [31:0] snap_f0_frac,
    input  wire        snap_f3_valid,
    input  wire [ 6:0] snap_f3_word,
    input  wire        snap_f3_pass,
    input  wire [10:0] snap_f3_chip,
    input  wire [31:0] snap_f3_epoch,
    // result
    output wire        snap_ready,
    output wire [31:0] snap_epoch,
    output wire [ 9:0] snap_chip,
    output wire [63:0] snap_carr,
    output wire [31:0] snap_frac
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer WORD_W = GA_TRK_WORD_W;
  localparam integer PHASE_W = 2 * GA_TRK_WORD_W;
  localparam integer CHIP_W = GA_TRK_CHIP_W;
  localparam integer LANE_W = GA_TRK_LANE_W;

  localparam [CHIP_W-1:0] CHIP_LEN = 11'd1023;

  // ---------------------------------------------------------------------------
  // Lane-0 state of the TIC word, then k steps of the words
  // ---------------------------------------------------------------------------
  // The stages pass the TIC word at different times: stage 0 holds the
  // phases and stage 3 the chip and epoch. The code fraction carries into
  // a small count that is added to the chip at the end.
  reg  [       PHASE_W-1:0] acc_carr;
  reg  [        WORD_W-1:0] acc_frac;
  reg  [        LANE_W-1:0] acc_carry;
  reg  [        LANE_W-1:0] acc_left;
  reg                       acc_taken;
  reg  [        CHIP_W-1:0] acc_chip;
  reg  [GA_TRK_EPOCH_W-1:0] acc_epoch;

  wire [        LANE_W-1:0] tic_lane;
  wire [               6:0] tic_word;
  wire                      take_f0;
  wire                      take_f3;
  wire                      stepping;
  wire [          WORD_W:0] frac_sum;
  wire [       PHASE_W-1:0] carr_sum;

  assign tic_lane = snap_tic_pos[LANE_W-1:0];
  assign tic_word = snap_tic_pos[10:LANE_W];
  assign take_f0  = snap_on && !acc_taken && snap_f0_valid && (snap_f0_word == tic_word);
  assign take_f3  = snap_on && snap_f3_valid && (snap_f3_word == tic_word) && !snap_f3_pass;
  assign stepping = acc_taken && (acc_left != {LANE_W{1'b0}});
  assign frac_sum = {1'b0, acc_frac} + {1'b0, snap_code_word};
  assign carr_sum = acc_carr + {{WORD_W{snap_carr_word[WORD_W-1]}}, snap_carr_word};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_carr  <= {PHASE_W{1'b0}};
      acc_frac  <= {WORD_W{1'b0}};
      acc_carry <= {LANE_W{1'b0}};
      acc_left  <= {LANE_W{1'b0}};
      acc_taken <= 1'b0;
      acc_chip  <= {CHIP_W{1'b0}};
      acc_epoch <= {GA_TRK_EPOCH_W{1'b0}};
    end else begin
      if (take_f0) begin
        acc_carr  <= snap_f0_carr;
        acc_frac  <= snap_f0_frac;
        acc_carry <= {LANE_W{1'b0}};
        acc_left  <= tic_lane;
        acc_taken <= 1'b1;
      end else if (stepping) begin
        acc_carr  <= carr_sum;
        acc_frac  <= frac_sum[WORD_W-1:0];
        acc_carry <= acc_carry + {{(LANE_W - 1) {1'b0}}, frac_sum[WORD_W]};
        acc_left  <= acc_left - 1'b1;
      end
      if (take_f3) begin
        acc_chip  <= snap_f3_chip;
        acc_epoch <= snap_f3_epoch;
      end
      if (snap_go || snap_clear) begin
        acc_taken <= 1'b0;
        acc_left  <= {LANE_W{1'b0}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chip wrap
  // ---------------------------------------------------------------------------
  wire [CHIP_W-1:0] chip_sum;
  wire              chip_wrap;

  // The chip after the wrap is below 1023
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHIP_W-1:0] chip_out;
  /* verilator lint_on UNUSEDSIGNAL */

  assign chip_sum   = acc_chip + {{(CHIP_W - LANE_W) {1'b0}}, acc_carry};
  assign chip_wrap  = (chip_sum >= CHIP_LEN);
  assign chip_out   = chip_sum - (chip_wrap ? CHIP_LEN : {CHIP_W{1'b0}});

  assign snap_ready = acc_taken && (acc_left == {LANE_W{1'b0}});
  assign snap_epoch = acc_epoch + {{(GA_TRK_EPOCH_W - 1) {1'b0}}, chip_wrap};
  assign snap_chip  = chip_out[GA_TRK_G_W-1:0];
  assign snap_carr  = acc_carr;
  assign snap_frac  = acc_frac;

endmodule
