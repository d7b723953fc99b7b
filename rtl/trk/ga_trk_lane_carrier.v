// =============================================================================
// ga_trk_lane_carrier.v : carrier table index of each lane
// =============================================================================

module ga_trk_lane_carrier (
    input  wire        clk,
    input  wire        rst_n,
    // slot constant
    input  wire        carr_load,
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
        carry = (a[i] & b[i]) | (carry & (a[i] ^ b[i]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Carrier word of the slot
  // ---------------------------------------------------------------------------
  // The word is loaded one cycle after the slot load and read in word stage
  // 1, which holds no word at that time.
  reg [PHASE_W-1:0] carr_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carr_word <= {PHASE_W{1'b0}};
    end else if (carr_load) begin
      carr_word <= carr_word_hi;
    end
  end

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
  // Lane k adds C, 2C, 4C or 8C to the phase of the lane that differs from
  // it in its top set bit, so each lane costs one adder. Only the top four
  // bits of each sum are kept, but every carry is exact.
  wire [PHASE_W-1:0] phase[0:LANES-1];

  assign phase[0] = w1_phase;

  genvar g;

  generate
    for (g = 1; g < LANES; g = g + 1) begin : g_phase
      localparam integer TOP = (g >= 8) ? 8 : (g >= 4) ? 4 : (g >= 2) ? 2 : 1;
      localparam integer SHIFT = (g >= 8) ? 3 : (g >= 4) ? 2 : (g >= 2) ? 1 : 0;

      assign phase[g] = ripple_add(phase[g-TOP], carr_word << SHIFT);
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
