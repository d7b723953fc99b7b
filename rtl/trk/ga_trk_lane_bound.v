// =============================================================================
// ga_trk_lane_bound.v : last lane short of a chip boundary
// =============================================================================

module ga_trk_lane_bound (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        bound_adv,
    input  wire [15:0] bound_step,
    input  wire [16:0] bound_rem,
    output reg  [ 3:0] bound_lane
);

  // ---------------------------------------------------------------------------
  // Non-restoring division
  // ---------------------------------------------------------------------------
  // bound_lane is min(room / bound_step, 15), the last lane k with
  // k x W <= room. The first step, room - 8 W, is taken and registered by
  // the lane chip module in the previous position stage and arrives as
  // bound_rem. If the room holds 16 steps or more, every remainder stays
  // positive and the result is 15, so no separate clamp is needed. The
  // remainder is 17 bits signed, which holds for any W below 2^13.
  localparam integer REM_W = 17;

  // Ripple adder that subtracts when sub is set. It is the smallest form in
  // cells, and the division has ample time in its stage.
  function automatic [REM_W-1:0] add_sub;
    input [REM_W-1:0] a;
    input [REM_W-1:0] b;
    input sub;
    integer i;
    reg carry;
    reg bit_b;
    begin
      carry = sub;
      for (i = 0; i < REM_W; i = i + 1) begin
        bit_b = b[i] ^ sub;
        add_sub[i] = a[i] ^ bit_b ^ carry;
        carry = (a[i] & bit_b) | (carry & (a[i] ^ bit_b));
      end
    end
  endfunction

  wire [REM_W-1:0] step_1;
  wire [REM_W-1:0] step_2;
  wire [REM_W-1:0] step_4;
  wire [REM_W-1:0] rem_8;

  assign step_1 = {1'b0, bound_step};
  assign step_2 = {bound_step, 1'b0};
  assign step_4 = {bound_step[14:0], 2'b00};
  assign rem_8  = bound_rem;

  // 4 W, 2 W and W, each added back after a negative step
  wire [REM_W-1:0] rem_4;
  wire [REM_W-1:0] rem_2;
  wire [REM_W-1:0] rem_1;

  assign rem_4 = add_sub(rem_8, step_4, !rem_8[REM_W-1]);
  assign rem_2 = add_sub(rem_4, step_2, !rem_4[REM_W-1]);
  assign rem_1 = add_sub(rem_2, step_1, !rem_2[REM_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_lane <= 4'd0;
    end else if (bound_adv) begin
      bound_lane <= ~{rem_8[REM_W-1], rem_4[REM_W-1], rem_2[REM_W-1], rem_1[REM_W-1]};
    end
  end

endmodule
