// =============================================================================
// ga_trk_corr_lanes_sva.sv : lane slot constants and word stage timing
// =============================================================================

module ga_trk_corr_lanes_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        lane_slot_load,
    input logic [15:0] lane_code_hi,
    input logic [15:0] lane_carr_hi,
    input logic [ 4:0] lane_spacing,
    input logic        lane_adv,
    input logic        load_carr,
    input logic        w1_valid,
    input logic        w2_valid,
    input logic [15:0] code_word
);

  // ---------------------------------------------------------------------------
  // Slot constants
  // ---------------------------------------------------------------------------
  // The 15 lane offsets of a word must stay within one chip, which the code
  // word range of the interface guarantees with margin.
  a_code_word_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_slot_load |-> lane_code_hi <= 16'd4369);

  // The carrier word is read in word stage 1.
  a_carr_word_free :
  assert property (@(posedge clk) disable iff (!rst_n) load_carr |-> !w1_valid);

  // The lanes read both words straight from the correlator, which must hold
  // the values of the slot load for every word of the slot.
  logic [15:0] sva_code_load;
  logic [15:0] sva_carr_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_code_load <= '0;
      sva_carr_load <= '0;
    end else begin
      if (lane_slot_load) begin
        sva_code_load <= lane_code_hi;
      end
      if (load_carr) begin
        sva_carr_load <= lane_carr_hi;
      end
    end
  end

  a_code_word_slot :
  assert property (@(posedge clk) disable iff (!rst_n) w2_valid |-> lane_code_hi == sva_code_load);

  a_carr_word_slot :
  assert property (@(posedge clk) disable iff (!rst_n) w1_valid |-> lane_carr_hi == sva_carr_load);

  // ---------------------------------------------------------------------------
  // Values of a word's position stages
  // ---------------------------------------------------------------------------
  // The spacing and code word are read in the position stages, and must be
  // the ones the word still sees in word stages 1 and 2.
  logic [ 4:0] sva_spacing [3];
  logic [15:0] sva_word_a  [4];
  logic [15:0] sva_word_b  [3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_spacing <= '{default: '0};
      sva_word_a  <= '{default: '0};
      sva_word_b  <= '{default: '0};
    end else begin
      if (lane_adv) begin
        sva_spacing[0] <= lane_spacing;
        sva_spacing[1] <= sva_spacing[0];
        sva_word_a[0]  <= code_word;
        sva_word_a[1]  <= sva_word_a[0];
        sva_word_b[0]  <= code_word;
      end
      sva_spacing[2] <= sva_spacing[1];
      sva_word_a[2]  <= sva_word_a[1];
      sva_word_a[3]  <= sva_word_a[2];
      sva_word_b[1]  <= sva_word_b[0];
      sva_word_b[2]  <= sva_word_b[1];
    end
  end

  a_spacing_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      w1_valid |-> lane_spacing == sva_spacing[2]);

  a_code_word_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      w2_valid |-> sva_word_a[3] == code_word && sva_word_b[2] == code_word);

endmodule

bind ga_trk_corr_lanes ga_trk_corr_lanes_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .lane_slot_load(lane_slot_load),
    .lane_code_hi  (lane_code_hi),
    .lane_carr_hi  (lane_carr_hi),
    .lane_spacing  (lane_spacing),
    .lane_adv      (lane_adv),
    .load_carr     (load_carr),
    .w1_valid      (w1_valid),
    .w2_valid      (w2_valid),
    .code_word     (u_chip.code_word)
);
