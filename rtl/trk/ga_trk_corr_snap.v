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
    input  wire        snap_f0_valid,
    input  wire [ 6:0] snap_f0_word,
    input  wire        snap_f3_valid,
    input  wire [ 6:0] snap_f3_word,
    input  wire        snap_f3_pass,
    input  wire [10:0] snap_f3_chip,
    input  wire [31:0] snap_f3_epoch,
    input  wire [ 1:0] snap_frac_carry,
    // phases through the spare rows and the front adders
    output wire        snap_stall,
    output wire        snap_wr,
    output wire        snap_wr_row,
    input  wire        snap_loaded,
    output wire        snap_step,
    output wire        snap_down,
    // result
    output wire        snap_ready,
    output wire [31:0] snap_epoch,
    output wire [ 9:0] snap_chip
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer CHIP_W = GA_TRK_CHIP_W;
  localparam integer LANE_W = GA_TRK_LANE_W;
  localparam integer EPOCH_W = GA_TRK_EPOCH_W;

  localparam [CHIP_W-1:0] CHIP_LEN = 11'd1023;

  // ---------------------------------------------------------------------------
  // Lane-0 phases of the TIC word
  // ---------------------------------------------------------------------------
  // Stage 0 reaches the TIC word first. The front holds it for a second
  // cycle, so that the code fraction and then the carrier phase go to the
  // two spare rows of the state RAM unchanged. The carrier row is written
  // second because its upper part settles one cycle after the last step.
  reg               taken;
  reg               second;

  wire [LANE_W-1:0] tic_lane;
  wire [       6:0] tic_word;
  wire              take_f0;
  wire              take_f3;

  assign tic_lane = snap_tic_pos[LANE_W-1:0];
  assign tic_word = snap_tic_pos[10:LANE_W];
  assign take_f0  = snap_on && !taken && snap_f0_valid && (snap_f0_word == tic_word);
  assign take_f3  = snap_on && snap_f3_valid && (snap_f3_word == tic_word) && !snap_f3_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken  <= 1'b0;
      second <= 1'b0;
    end else begin
      second <= take_f0;
      if (take_f0) begin
        taken <= 1'b1;
      end
      if (snap_go || snap_clear) begin
        taken  <= 1'b0;
        second <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chip and epoch at the TIC word
  // ---------------------------------------------------------------------------
  reg [ CHIP_W-1:0] chip_tic;
  reg [EPOCH_W-1:0] epoch_tic;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_tic  <= {CHIP_W{1'b0}};
      epoch_tic <= {EPOCH_W{1'b0}};
    end else if (take_f3) begin
      chip_tic  <= snap_f3_chip;
      epoch_tic <= snap_f3_epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // k steps of the words
  // ---------------------------------------------------------------------------
  // Once the phases are back in the front, lane k is reached in steps of
  // four and one times the words, and the code fraction carries into a
  // count that is added to the chip. The result waits one cycle after the
  // last step for the upper part of the carrier phase.
  reg  [LANE_W-1:0] left;
  reg  [LANE_W-1:0] carry;
  reg               stepping;
  reg               settling;

  wire              step;
  wire              step4;

  assign step  = stepping && (left != {LANE_W{1'b0}}) && (left < 4'd4);
  assign step4 = stepping && (left >= 4'd4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left     <= {LANE_W{1'b0}};
      carry    <= {LANE_W{1'b0}};
      stepping <= 1'b0;
      settling <= 1'b0;
    end else begin
      settling <= step || step4;
      if (snap_loaded) begin
        left     <= tic_lane;
        carry    <= {LANE_W{1'b0}};
        stepping <= 1'b1;
      end else if (step || step4) begin
        left  <= left - (step4 ? 4'd4 : 4'd1);
        carry <= carry + {2'b00, snap_frac_carry};
      end
      if (snap_go || snap_clear) begin
        stepping <= 1'b0;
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

  assign chip_sum = chip_tic + {{(CHIP_W - LANE_W) {1'b0}}, carry};
  assign chip_wrap = (chip_sum >= CHIP_LEN);
  assign chip_out = chip_sum - (chip_wrap ? CHIP_LEN : {CHIP_W{1'b0}});

  assign snap_stall = take_f0 || second;
  assign snap_wr = take_f0 || second;
  assign snap_wr_row = take_f0;
  assign snap_step = step || step4;
  assign snap_down = (snap_loaded && (tic_lane < 4'd4)) || (step4 && (left < 4'd8));
  assign snap_ready = stepping && (left == {LANE_W{1'b0}}) && !settling;
  assign snap_epoch = epoch_tic + {{(EPOCH_W - 1) {1'b0}}, chip_wrap};
  assign snap_chip = chip_out[GA_TRK_G_W-1:0];

endmodule
