// =============================================================================
// ga_trk_lane_carrier_sva.sv : lane table indices against the phase formula
// =============================================================================

module ga_trk_lane_carrier_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] carr_word_hi,
    input logic        carr_adv,
    input logic [15:0] carr_phase_hi,
    input logic [63:0] carr_index
);

  localparam int LANES = 16;

  // ---------------------------------------------------------------------------
  // Shadow phase
  // ---------------------------------------------------------------------------
  // The phase follows the two position stages and word stage 1, and the
  // index of lane k is ((phase + 2048 + k x C) mod 2^16) >> 12 with the
  // carrier word of word stage 1. The word's hold over a slot is checked in
  // ga_trk_corr_lanes_sva.
  logic [15:0] sva_phase [3];
  logic [63:0] sva_expect;
  logic [ 3:0] sva_filled;

  function automatic logic [63:0] lane_indices(input logic [15:0] phase, input logic [15:0] word);
    logic [63:0] indices;
    for (int k = 0; k < LANES; k++) begin
      logic [15:0] lane_phase;
      lane_phase = 16'(int'(phase) + 2048 + k * int'(word));
      indices[4*k+:4] = lane_phase[15:12];
    end
    return indices;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_phase  <= '{default: '0};
      sva_expect <= '0;
      sva_filled <= '0;
    end else begin
      if (carr_adv) begin
        sva_phase[0]  <= carr_phase_hi;
        sva_phase[1]  <= sva_phase[0];
        sva_filled[1:0] <= {sva_filled[0], 1'b1};
      end
      sva_phase[2]  <= sva_phase[1];
      sva_filled[2] <= sva_filled[1];
      sva_filled[3] <= sva_filled[2];
      sva_expect    <= lane_indices(sva_phase[2], carr_word_hi);
    end
  end

  a_index_phase :
  assert property (@(posedge clk) disable iff (!rst_n) sva_filled[3] |-> carr_index == sva_expect);

endmodule

bind ga_trk_lane_carrier ga_trk_lane_carrier_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .carr_word_hi (carr_word_hi),
    .carr_adv     (carr_adv),
    .carr_phase_hi(carr_phase_hi),
    .carr_index   (carr_index)
);
