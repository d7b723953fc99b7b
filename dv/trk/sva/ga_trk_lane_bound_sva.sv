// =============================================================================
// ga_trk_lane_bound_sva.sv : boundary lane against a direct division
// =============================================================================

module ga_trk_lane_bound_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        bound_adv,
    input logic [15:0] bound_step,
    input logic [15:0] bound_room,
    input logic [ 3:0] bound_lane
);

  // ---------------------------------------------------------------------------
  // Shadow division
  // ---------------------------------------------------------------------------
  // The room of one advance is divided when the next advance registers the
  // result, and only if the step held between the two. Steps of 2^13 and
  // above are outside the remainder width and are not checked.
  logic [15:0] sva_room;
  logic [15:0] sva_step;
  logic [ 3:0] sva_expect;
  logic        sva_loaded;
  logic        sva_check;

  function automatic logic [3:0] last_lane(input logic [15:0] room, input logic [15:0] step);
    int unsigned lanes;
    lanes = (step == 16'd0) ? 15 : int'(room) / int'(step);
    return (lanes > 15) ? 4'd15 : 4'(lanes);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_room   <= '0;
      sva_step   <= '0;
      sva_expect <= '0;
      sva_loaded <= 1'b0;
      sva_check  <= 1'b0;
    end else if (bound_adv) begin
      sva_room   <= bound_room;
      sva_step   <= bound_step;
      sva_loaded <= 1'b1;
      sva_expect <= last_lane(sva_room, bound_step);
      sva_check  <= sva_loaded && (bound_step == sva_step) && (bound_step < 16'h2000);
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
    .bound_room(bound_room),
    .bound_lane(bound_lane)
);
