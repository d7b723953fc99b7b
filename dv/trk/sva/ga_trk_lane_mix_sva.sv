// =============================================================================
// ga_trk_lane_mix_sva.sv : mixed lane terms against the carrier table
// =============================================================================

module ga_trk_lane_mix_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] mix_data,
    input logic [63:0] mix_index,
    input logic [15:0] mix_mask,
    input logic [95:0] mix_i,
    input logic [95:0] mix_q,
    input logic [15:0] mix_neg_i,
    input logic [15:0] mix_neg_q
);

  localparam int LANES = 16;

  // ---------------------------------------------------------------------------
  // Reference products
  // ---------------------------------------------------------------------------
  // Each lane term is its offset value, negated modulo 64 when its carry is
  // set, less 32, and must be mi or mq of the table, or zero for a masked
  // lane.
  function automatic int table_value(input int index);
    int values[16] = '{7, 6, 5, 3, 0, -3, -5, -6, -7, -6, -5, -3, 0, 3, 5, 6};
    return values[index & 15];
  endfunction

  function automatic int sample_value(input logic sign, input logic mag);
    int value;
    value = mag ? 3 : 1;
    return sign ? -value : value;
  endfunction

  function automatic int lane_term(input logic [5:0] value, input logic carry);
    return int'(((value ^ {6{carry}}) + 6'(carry)) & 6'h3f) - 32;
  endfunction

  function automatic logic lanes_fit(input logic [63:0] data, input logic [63:0] index,
                                     input logic [15:0] mask, input logic [95:0] value_i,
                                     input logic [95:0] value_q, input logic [15:0] neg_i,
                                     input logic [15:0] neg_q);
    logic fits;
    fits = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      int si, sq, c, s, mi, mq;
      si = sample_value(data[4*k+3], data[4*k+2]);
      sq = sample_value(data[4*k+1], data[4*k]);
      c  = table_value(int'(index[4*k+:4]));
      s  = table_value(int'(index[4*k+:4]) - 4);
      mi = mask[k] ? si * c + sq * s : 0;
      mq = mask[k] ? sq * c - si * s : 0;
      fits &= (lane_term(value_i[6*k+:6], neg_i[k]) == mi);
      fits &= (lane_term(value_q[6*k+:6], neg_q[k]) == mq);
    end
    return fits;
  endfunction

  a_mix_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      lanes_fit(mix_data, mix_index, mix_mask, mix_i, mix_q, mix_neg_i, mix_neg_q));

endmodule

// The mixing is combinational, so its checker is clocked from the lanes.
bind ga_trk_corr_lanes ga_trk_lane_mix_sva u_mix_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .mix_data (w2_data),
    .mix_index(w2_index),
    .mix_mask (w2_mask),
    .mix_i    (w2_mix_i),
    .mix_q    (w2_mix_q),
    .mix_neg_i(w2_neg_i),
    .mix_neg_q(w2_neg_q)
);
