// =============================================================================
// ga_trk_lane_chip_sva.sv : lane crossings and chip indices against positions
// =============================================================================

module ga_trk_lane_chip_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [17:0] chip_dither_ofs,
    input logic [ 4:0] chip_spacing,
    input logic        chip_adv,
    input logic [15:0] chip_frac_hi,
    input logic [15:0] chip_hit,
    input logic [15:0] code_word,
    input logic [ 3:0] edge_e,
    input logic [ 3:0] edge_p,
    input logic [ 3:0] edge_l,
    input logic [ 1:0] pos2_index_e,
    input logic [ 1:0] pos2_index_p,
    input logic [ 1:0] pos2_index_l,
    input logic [ 3:0] chip_window,
    input logic [ 3:0] w1_edge_e,
    input logic [ 3:0] w1_edge_p,
    input logic [ 3:0] w1_edge_l,
    input logic [ 2:0] w1_next
);

  localparam int LANES = 16;

  // ---------------------------------------------------------------------------
  // Shadow positions
  // ---------------------------------------------------------------------------
  // The lane 0 positions of an advance are kept for two advances, with the
  // code word in use at each, and checked once both advances saw the same
  // word and its 15 lane offsets stay within one chip. Entry 0 holds the
  // newest advance.
  logic [15:0] sva_frac    [2];
  logic [17:0] sva_base_p  [2];
  logic [ 4:0] sva_spacing [2];
  logic [15:0] sva_word    [2];
  logic [ 1:0] sva_loaded;
  logic        sva_check;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_frac    <= '{default: '0};
      sva_base_p  <= '{default: '0};
      sva_spacing <= '{default: '0};
      sva_word    <= '{default: '0};
      sva_loaded  <= '0;
      sva_check   <= 1'b0;
    end else if (chip_adv) begin
      sva_frac[0]    <= chip_frac_hi;
      sva_base_p[0]  <= 18'({2'b00, chip_frac_hi} + chip_dither_ofs);
      sva_spacing[0] <= chip_spacing;
      sva_word[0]    <= code_word;
      sva_frac[1]    <= sva_frac[0];
      sva_base_p[1]  <= sva_base_p[0];
      sva_spacing[1] <= sva_spacing[0];
      sva_word[1]    <= sva_word[0];
      sva_loaded     <= {sva_loaded[0], 1'b1};
      sva_check      <= sva_loaded[0] && (sva_word[0] == code_word) && (code_word <= 16'd4369);
    end
  end

  // Chip index of lane k, -1 to 2 as 0 to 3, and the lanes before the edge
  // keep the index of lane 0 while the others take the next one.
  function automatic logic index_fits(input logic [17:0] base, input logic [15:0] word,
                                      input logic [3:0] edge_lane, input logic [1:0] first);
    logic fits;
    fits = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      int unsigned index;
      index = (int'(base) + k * int'(word)) >> 16;
      if (k <= int'(edge_lane)) begin
        fits &= (index == int'(first));
      end else begin
        fits &= (index == int'(first) + 1);
      end
    end
    return fits;
  endfunction

  function automatic logic hits_fit(input logic [15:0] frac, input logic [15:0] word,
                                    input logic [15:0] hit);
    logic fits;
    fits = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      fits &= (hit[k] == (int'(frac) + k * int'(word) >= 65536));
    end
    return fits;
  endfunction

  wire [17:0] sva_h = {2'b00, sva_spacing[1], 11'd0};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  a_hit_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chip_hit[0] && ((chip_hit & ~(chip_hit >> 1) & 16'h7fff) == 16'd0));

  a_hit_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_check |-> hits_fit(sva_frac[1], sva_word[0], chip_hit));

  a_index_p :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_check |-> index_fits(sva_base_p[1], sva_word[0], edge_p, pos2_index_p));

  a_index_e :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_check |-> index_fits(sva_base_p[1] + sva_h, sva_word[0], edge_e, pos2_index_e));

  a_index_l :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_check |-> index_fits(sva_base_p[1] - sva_h, sva_word[0], edge_l, pos2_index_l));

  // ---------------------------------------------------------------------------
  // Lane chips at word issue
  // ---------------------------------------------------------------------------
  // Each lane's chip bit is the window bit of its index, lane 0's up to the
  // edge and the next one after it. Stage 1 sends an edge and the chip bit
  // after it, with the opposite bit up to the edge.
  function automatic logic [15:0] window_chips(input logic [3:0] window, input logic [1:0] first,
                                               input logic [3:0] edge_lane);
    logic [15:0] chips;
    for (int k = 0; k < LANES; k++) begin
      chips[k] = window[2'(first+((k>int'(edge_lane))?1:0))];
    end
    return chips;
  endfunction

  function automatic logic [15:0] sent_chips(input logic [3:0] edge_lane, input logic next);
    logic [15:0] chips;
    for (int k = 0; k < LANES; k++) begin
      chips[k] = (k <= int'(edge_lane)) ? !next : next;
    end
    return chips;
  endfunction

  logic [15:0] sva_chips_e;
  logic [15:0] sva_chips_p;
  logic [15:0] sva_chips_l;
  logic        sva_issued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_chips_e <= '0;
      sva_chips_p <= '0;
      sva_chips_l <= '0;
      sva_issued  <= 1'b0;
    end else begin
      sva_chips_e <= window_chips(chip_window, pos2_index_e, edge_e);
      sva_chips_p <= window_chips(chip_window, pos2_index_p, edge_p);
      sva_chips_l <= window_chips(chip_window, pos2_index_l, edge_l);
      sva_issued  <= 1'b1;
    end
  end

  a_chips_e :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_issued |-> sent_chips(w1_edge_e, w1_next[0]) == sva_chips_e);

  a_chips_p :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_issued |-> sent_chips(w1_edge_p, w1_next[1]) == sva_chips_p);

  a_chips_l :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_issued |-> sent_chips(w1_edge_l, w1_next[2]) == sva_chips_l);

  c_cross_p :
  cover property (@(posedge clk) disable iff (!rst_n) sva_check && edge_p != 4'd15);

endmodule

bind ga_trk_lane_chip ga_trk_lane_chip_sva u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .chip_dither_ofs(chip_dither_ofs),
    .chip_spacing   (chip_spacing),
    .chip_adv       (chip_adv),
    .chip_frac_hi   (chip_frac_hi),
    .chip_hit       (chip_hit),
    .code_word      (code_word),
    .edge_e         (edge_e),
    .edge_p         (edge_p),
    .edge_l         (edge_l),
    .pos2_index_e   (pos2_index_e),
    .pos2_index_p   (pos2_index_p),
    .pos2_index_l   (pos2_index_l),
    .chip_window    (chip_window),
    .w1_edge_e      (w1_edge_e),
    .w1_edge_p      (w1_edge_p),
    .w1_edge_l      (w1_edge_l),
    .w1_next        (w1_next)
);
