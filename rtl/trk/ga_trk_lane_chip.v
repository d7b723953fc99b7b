// =============================================================================
// ga_trk_lane_chip.v : lane chip boundaries and early, prompt, late chips
// =============================================================================

module ga_trk_lane_chip (
    input  wire        clk,
    input  wire        rst_n,
    // slot constants
    input  wire [15:0] chip_code_hi,
    input  wire [17:0] chip_dither_ofs,
    input  wire [ 4:0] chip_spacing,
    // position stages
    input  wire        chip_adv,
    input  wire [15:0] chip_frac_hi,
    output wire [15:0] chip_hit,
    // word stages
    input  wire [ 3:0] chip_window,
    output reg  [ 3:0] chip_edge_e,
    output reg  [ 3:0] chip_edge_p,
    output reg  [ 3:0] chip_edge_l,
    output reg  [ 2:0] chip_next
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer LANES = GA_TRK_LANES;
  localparam integer OFS_W = 16;
  localparam integer BASE_W = 18;
  localparam integer LOW_W = 11;
  localparam integer HIGH_W = BASE_W - LOW_W;
  localparam integer INDEX_W = 2;
  localparam integer EDGE_W = 4;

  localparam integer REM_W = 17;
  localparam integer ROOM_HI = OFS_W - LOW_W;
  localparam integer REM_HI = REM_W - LOW_W;

  localparam [EDGE_W-1:0] LAST_LANE = 4'd15;

  // ---------------------------------------------------------------------------
  // Code word of the slot
  // ---------------------------------------------------------------------------
  // The code word, dither and spacing are all read in the position stages,
  // two advances before a word issues. The correlator sets them ahead of
  // the slot's first advance and holds them until the slot has drained.
  wire [OFS_W-1:0] code_word;

  assign code_word = chip_code_hi;

  // ---------------------------------------------------------------------------
  // Lane 0 positions
  // ---------------------------------------------------------------------------
  // The base F + d + 2^16 of lane 0 holds the prompt chip index (-1 to 2
  // as 0 to 3) in bits 17:16. Early and late add and subtract
  // h = SPACING x 2048, which leaves the low 11 bits alone.
  wire [BASE_W-1:0] base_p;
  wire [HIGH_W-1:0] high_p;
  wire [HIGH_W-1:0] high_e;
  wire [HIGH_W-1:0] high_l;

  assign base_p = {2'b00, chip_frac_hi} + chip_dither_ofs;
  assign high_p = base_p[BASE_W-1:LOW_W];
  assign high_e = high_p + {2'b00, chip_spacing};
  assign high_l = high_p - {2'b00, chip_spacing};

  // ---------------------------------------------------------------------------
  // Chip boundaries
  // ---------------------------------------------------------------------------
  // Lane k crosses into the next chip once k x W exceeds the room left in
  // the chip of lane 0, 2^16 - 1 - (position mod 2^16). The lane offsets
  // of a slot span less than one chip, so each word has at most one
  // crossing per position: lanes up to the edge keep lane 0's chip and the
  // rest take the next one. The edge is the quotient room / W, limited to
  // 15, and its first step room - 8 W is taken here in the first position
  // stage.
  //
  // The rooms of early, prompt and late differ only above bit 10, so the
  // low bits of their first step and the borrow out of them are formed and
  // held once, and each high part takes in that borrow. The subtractors
  // ripple, which is the smallest form in cells.
  wire [  OFS_W-1:0] room_hit;
  wire [  LOW_W-1:0] room_low;
  wire [ROOM_HI-1:0] room_high[0:2];
  wire [  REM_W-1:0] step_8;
  reg  [  REM_W-1:0] next_hit;
  reg  [  LOW_W-1:0] next_low;
  reg  [ REM_HI-1:0] next_high[0:2];

  assign room_hit     = ~chip_frac_hi;
  assign room_low     = ~base_p[LOW_W-1:0];
  assign room_high[0] = ~high_e[ROOM_HI-1:0];
  assign room_high[1] = ~high_p[ROOM_HI-1:0];
  assign room_high[2] = ~high_l[ROOM_HI-1:0];
  assign step_8       = {code_word[REM_W-4:0], 3'b000};

  always @(*) begin : p_first
    integer i;
    integer x;
    reg     room_bit;
    reg     step_bit;
    reg     carry;
    reg     low_carry;

    carry = 1'b1;
    for (i = 0; i < REM_W; i = i + 1) begin
      room_bit = (i < OFS_W) ? room_hit[i] : 1'b0;
      step_bit = !step_8[i];
      next_hit[i] = room_bit ^ step_bit ^ carry;
      carry = (room_bit & step_bit) | (carry & (room_bit ^ step_bit));
    end

    carry = 1'b1;
    for (i = 0; i < LOW_W; i = i + 1) begin
      step_bit = !step_8[i];
      next_low[i] = room_low[i] ^ step_bit ^ carry;
      carry = (room_low[i] & step_bit) | (carry & (room_low[i] ^ step_bit));
    end
    low_carry = carry;

    for (x = 0; x < 3; x = x + 1) begin
      carry = low_carry;
      for (i = 0; i < REM_HI; i = i + 1) begin
        room_bit = (i < ROOM_HI) ? room_high[x][i] : 1'b0;
        step_bit = !step_8[LOW_W+i];
        next_high[x][i] = room_bit ^ step_bit ^ carry;
        carry = (room_bit & step_bit) | (carry & (room_bit ^ step_bit));
      end
    end
  end

  // First step
  reg [ REM_W-1:0] rem_hit;
  reg [ LOW_W-1:0] rem_low;
  reg [REM_HI-1:0] rem_e;
  reg [REM_HI-1:0] rem_p;
  reg [REM_HI-1:0] rem_l;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_hit <= {REM_W{1'b0}};
      rem_low <= {LOW_W{1'b0}};
      rem_e   <= {REM_HI{1'b0}};
      rem_p   <= {REM_HI{1'b0}};
      rem_l   <= {REM_HI{1'b0}};
    end else if (chip_adv) begin
      rem_hit <= next_hit;
      rem_low <= next_low;
      rem_e   <= next_high[0];
      rem_p   <= next_high[1];
      rem_l   <= next_high[2];
    end
  end

  // Remaining steps
  wire [EDGE_W-1:0] edge_hit;
  wire [EDGE_W-1:0] edge_e;
  wire [EDGE_W-1:0] edge_p;
  wire [EDGE_W-1:0] edge_l;

  ga_trk_lane_bound u_bound_hit (
      .clk       (clk),
      .rst_n     (rst_n),
      .bound_adv (chip_adv),
      .bound_step(code_word),
      .bound_rem (rem_hit),
      .bound_lane(edge_hit)
  );

  ga_trk_lane_bound u_bound_e (
      .clk       (clk),
      .rst_n     (rst_n),
      .bound_adv (chip_adv),
      .bound_step(code_word),
      .bound_rem ({rem_e, rem_low}),
      .bound_lane(edge_e)
  );

  ga_trk_lane_bound u_bound_p (
      .clk       (clk),
      .rst_n     (rst_n),
      .bound_adv (chip_adv),
      .bound_step(code_word),
      .bound_rem ({rem_p, rem_low}),
      .bound_lane(edge_p)
  );

  ga_trk_lane_bound u_bound_l (
      .clk       (clk),
      .rst_n     (rst_n),
      .bound_adv (chip_adv),
      .bound_step(code_word),
      .bound_rem ({rem_l, rem_low}),
      .bound_lane(edge_l)
  );

  // Lane k reaches the next chip if F + k x W >= 2^16, and lane 0 never does.
  genvar g;

  assign chip_hit[0] = 1'b0;

  generate
    for (g = 1; g < LANES; g = g + 1) begin : g_hit
      assign chip_hit[g] = (edge_hit < g);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Chip index of lane 0
  // ---------------------------------------------------------------------------
  reg [INDEX_W-1:0] pos1_index_e;
  reg [INDEX_W-1:0] pos1_index_p;
  reg [INDEX_W-1:0] pos1_index_l;
  reg [INDEX_W-1:0] pos2_index_e;
  reg [INDEX_W-1:0] pos2_index_p;
  reg [INDEX_W-1:0] pos2_index_l;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos1_index_e <= {INDEX_W{1'b0}};
      pos1_index_p <= {INDEX_W{1'b0}};
      pos1_index_l <= {INDEX_W{1'b0}};
      pos2_index_e <= {INDEX_W{1'b0}};
      pos2_index_p <= {INDEX_W{1'b0}};
      pos2_index_l <= {INDEX_W{1'b0}};
    end else if (chip_adv) begin
      pos1_index_e <= high_e[HIGH_W-1:ROOM_HI];
      pos1_index_p <= high_p[HIGH_W-1:ROOM_HI];
      pos1_index_l <= high_l[HIGH_W-1:ROOM_HI];
      pos2_index_e <= pos1_index_e;
      pos2_index_p <= pos1_index_p;
      pos2_index_l <= pos1_index_l;
    end
  end

  // ---------------------------------------------------------------------------
  // Chips at word issue
  // ---------------------------------------------------------------------------
  // Window bit j is the chip at offset j - 1. Lanes up to the edge take the
  // chip of lane 0 and the others the next chip, which is sent as its bit.
  // Where both chips are equal the edge moves to lane 15, so that every
  // word has one chip up to the edge and its opposite after it. An index
  // of 3 has no next chip in the window, and then no lane crosses, so the
  // wrapped bit is never used.
  wire [2:0] first;
  wire [2:0] same;

  assign first[0] = chip_window[pos2_index_e];
  assign first[1] = chip_window[pos2_index_p];
  assign first[2] = chip_window[pos2_index_l];
  assign same[0]  = (first[0] == chip_window[pos2_index_e+1'b1]);
  assign same[1]  = (first[1] == chip_window[pos2_index_p+1'b1]);
  assign same[2]  = (first[2] == chip_window[pos2_index_l+1'b1]);

  reg [EDGE_W-1:0] w1_edge_e;
  reg [EDGE_W-1:0] w1_edge_p;
  reg [EDGE_W-1:0] w1_edge_l;
  reg [       2:0] w1_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_edge_e   <= {EDGE_W{1'b0}};
      w1_edge_p   <= {EDGE_W{1'b0}};
      w1_edge_l   <= {EDGE_W{1'b0}};
      w1_next     <= 3'd0;
      chip_edge_e <= {EDGE_W{1'b0}};
      chip_edge_p <= {EDGE_W{1'b0}};
      chip_edge_l <= {EDGE_W{1'b0}};
      chip_next   <= 3'd0;
    end else begin
      w1_edge_e   <= same[0] ? LAST_LANE : edge_e;
      w1_edge_p   <= same[1] ? LAST_LANE : edge_p;
      w1_edge_l   <= same[2] ? LAST_LANE : edge_l;
      w1_next     <= ~first;
      chip_edge_e <= w1_edge_e;
      chip_edge_p <= w1_edge_p;
      chip_edge_l <= w1_edge_l;
      chip_next   <= w1_next;
    end
  end

endmodule
