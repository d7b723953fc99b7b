// =============================================================================
// ga_trk_lane_bound_sva.sv : boundary lane against a direct division
// =============================================================================

module ga_trk_lane_bound_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        bound_adv,
    input logic [15:0] bound_step,
    input logic [16:0] bound_rem,
    input logic [ 3:0] bound_lane
);

  // ---------------------------------------------------------------------------
  // Shadow division
  // ---------------------------------------------------------------------------
  // The first step room - 8 W arrives as bound_rem, and an advance registers
  // the quotient of room = bound_rem + 8 W by the step of that advance.
  // Rooms outside 16 bits are not first steps of a room and steps of 2^13
  // and above are outside the remainder width, and neither is checked.
  logic [3:0] sva_expect;
  logic       sva_check;
  int         sva_room;

  function automatic logic [3:0] last_lane(input int room, input logic [15:0] step);
    int unsigned lanes;
    lanes = (step == 16'd0) ? 15 : room / int'(step);
    return (lanes > 15) ? 4'd15 : 4'(lanes);
  endfunction

  assign sva_room = int'($signed(bound_rem)) + 8 * int'(bound_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_expect <= '0;
      sva_check  <= 1'b0;
    end else if (bound_adv) begin
      sva_expect <= last_lane(sva_room, bound_step);
      sva_check  <= (sva_room >= 0) && (sva_room < 65536) && (bound_step < 16'h2000);
    end
  end

  a_lane_quotient :
  assert property (@(posedge clk) disable iff (!rst_n) sva_check |-> bound_lane == sva_expect);

  c_lane_inner :
  cover property (@(posedge clk) disable iff (!rst_n) sva_check && bound_lane > 4'd0 && bound_lane < 4'd15);

endmodule

bind ga_trk_lane_bound ga_trk_lane_bound_sva u_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .bound_adv (bound_adv),
    .bound_step(bound_step),
    .bound_rem (bound_rem),
    .bound_lane(bound_lane)
);
