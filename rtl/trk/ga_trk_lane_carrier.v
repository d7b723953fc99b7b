// =============================================================================
// ga_trk_lane_carrier.v : carrier table index of each lane
// =============================================================================

module ga_trk_lane_carrier (
    input  wire        clk,
    input  wire        rst_n,
    // slot constant
    input  wire [15:0] carr_word_hi,
    // position stages
    input  wire        carr_adv,
    input  wire [15:0] carr_phase_hi,
    // word stage 2
    output reg  [63:0] carr_index
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer LANES = GA_TRK_LANES;
  localparam integer PHASE_W = 16;
  localparam integer INDEX_W = 4;
  localparam integer BASES = 4;

  localparam [PHASE_W-1:0] CARR_HALF_BIN = 16'd2048;

  // Ripple adder, the smallest in cells, with time to spare in word stage 1
  function automatic [PHASE_W-1:0] ripple_add;
    input [PHASE_W-1:0] a;
    input [PHASE_W-1:0] b;
    integer i;
    reg carry;
    begin
      carry = 1'b0;
      for (i = 0; i < PHASE_W; i = i + 1) begin
        ripple_add[i] = a[i] ^ b[i] ^ carry;
        carry = (a[i] & b[i]) | (a[i] & carry) | (b[i] & carry);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Phase of lane 0
  // ---------------------------------------------------------------------------
  reg [PHASE_W-1:0] pos1_phase;
  reg [PHASE_W-1:0] pos2_phase;
  reg [PHASE_W-1:0] w1_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos1_phase <= {PHASE_W{1'b0}};
      pos2_phase <= {PHASE_W{1'b0}};
    end else if (carr_adv) begin
      pos1_phase <= carr_phase_hi + CARR_HALF_BIN;
      pos2_phase <= pos1_phase;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_phase <= {PHASE_W{1'b0}};
    end else begin
      w1_phase <= pos2_phase;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane phases
  // ---------------------------------------------------------------------------
  // The carrier word is read straight from the correlator, which holds it
  // from the slot's control row read until the slot has drained.
  //
  // Lanes 0 to 3 are formed in full, and lane k of 4 to 15 adds 4C, 8C or
  // 12C to lane k mod 4, which keeps the adder chains short. Only the top
  // four bits of lanes 4 to 15 are kept, but every carry is exact. The
  // carry is written as a three-term majority, which maps to fewer cells
  // here than the propagate form.
  wire [PHASE_W-1:0] word_4;
  wire [PHASE_W-1:0] word_8;
  wire [PHASE_W-1:0] word_12;
  wire [PHASE_W-1:0] phase   [0:LANES-1];

  assign word_4   = carr_word_hi << 2;
  assign word_8   = carr_word_hi << 3;
  assign word_12  = ripple_add(word_8, word_4);

  assign phase[0] = w1_phase;
  assign phase[1] = ripple_add(phase[0], carr_word_hi);
  assign phase[2] = ripple_add(phase[0], carr_word_hi << 1);
  assign phase[3] = ripple_add(phase[1], carr_word_hi << 1);

  genvar g;

  generate
    for (g = BASES; g < LANES; g = g + 1) begin : g_phase
      localparam integer ROW = g / BASES;

      assign phase[g] = ripple_add(
          phase[g%BASES], (ROW == 3) ? word_12 : ((ROW == 2) ? word_8 : word_4)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Table index at word stage 2
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin : p_index
    integer k;

    if (!rst_n) begin
      carr_index <= {(LANES * INDEX_W) {1'b0}};
    end else begin
      for (k = 0; k < LANES; k = k + 1) begin
        carr_index[INDEX_W*k+:INDEX_W] <= phase[k][PHASE_W-1:PHASE_W-INDEX_W];
      end
    end
  end

endmodule
