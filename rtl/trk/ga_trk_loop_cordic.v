// =============================================================================
// ga_trk_loop_cordic.v : iterative vectoring CORDIC for the prompt angle
// =============================================================================

module ga_trk_loop_cordic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cordic_clear,
    input  wire        cordic_start,
    input  wire [23:0] cordic_ip,
    input  wire [23:0] cordic_qp,
    output wire [15:0] cordic_theta,
    output wire        cordic_done
);

  `include "ga_trk_defs.vh"

  localparam integer XY_W = GA_TRK_CORDIC_W;
  localparam integer Z_W = GA_TRK_ANGLE_W + GA_TRK_CORDIC_GUARD;
  localparam integer ITER_W = 4;
  localparam [Z_W-1:0] QUARTER = 20'd262144;
  localparam [Z_W-1:0] ROUND = 20'd8;
  localparam integer LAST_ITER_I = GA_TRK_CORDIC_ITER - 1;
  localparam [ITER_W-1:0] LAST_ITER = LAST_ITER_I[ITER_W-1:0];

  // ---------------------------------------------------------------------------
  // Angle table
  // ---------------------------------------------------------------------------
  function [Z_W-1:0] angle;
    input [ITER_W-1:0] iter;
    begin
      case (iter)
        4'd0:    angle = 20'd131072;
        4'd1:    angle = 20'd77376;
        4'd2:    angle = 20'd40884;
        4'd3:    angle = 20'd20753;
        4'd4:    angle = 20'd10417;
        4'd5:    angle = 20'd5213;
        4'd6:    angle = 20'd2607;
        4'd7:    angle = 20'd1304;
        4'd8:    angle = 20'd652;
        4'd9:    angle = 20'd326;
        4'd10:   angle = 20'd163;
        4'd11:   angle = 20'd81;
        4'd12:   angle = 20'd41;
        4'd13:   angle = 20'd20;
        4'd14:   angle = 20'd10;
        default: angle = 20'd0;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Iterations
  // ---------------------------------------------------------------------------
  // Each iteration takes two cycles on one shifter and one adder. The first
  // cycle forms the new y into a holding register from x, the second the new
  // x from the old y, with the direction taken from the old y in both. The
  // turn into the right half plane for a negative IP is one more iteration
  // with x and y cleared on the left, no shift and a quarter cycle for the
  // angle. The turn takes its two cycles for every IP and changes nothing
  // for IP >= 0, so the angle is always ready at the same step and every
  // update has the same length.
  reg signed [XY_W-1:0] cordic_x_q;
  reg signed [XY_W-1:0] cordic_y_q;
  reg signed [XY_W-1:0] cordic_hold_q;
  reg [Z_W-1:0] cordic_z_q;
  reg [ITER_W-1:0] cordic_iter_q;
  reg cordic_half_q;
  reg cordic_turn_q;
  reg cordic_flip_q;
  reg cordic_busy_q;
  reg cordic_done_q;

  wire y_neg = cordic_y_q[XY_W-1];
  wire signed [XY_W-1:0] shift_in = cordic_half_q ? cordic_y_q : cordic_x_q;
  wire signed [XY_W-1:0] shifted = shift_in >>> cordic_iter_q;
  wire signed [XY_W-1:0] left_pick = cordic_half_q ? cordic_x_q : cordic_y_q;
  wire signed [XY_W-1:0] left_in = cordic_turn_q ? {XY_W{1'b0}} : left_pick;
  // The new y subtracts for y >= 0, the new x adds.
  wire subtract = cordic_half_q ? y_neg : ~y_neg;
  wire [Z_W-1:0] z_step = cordic_turn_q ? QUARTER : angle(cordic_iter_q);
  wire last_iter = (cordic_iter_q == LAST_ITER) && !cordic_turn_q && cordic_half_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_busy_q <= 1'b0;
      cordic_done_q <= 1'b0;
      cordic_turn_q <= 1'b0;
      cordic_flip_q <= 1'b0;
      cordic_half_q <= 1'b0;
      cordic_iter_q <= {ITER_W{1'b0}};
    end else if (cordic_clear) begin
      cordic_busy_q <= 1'b0;
      cordic_done_q <= 1'b0;
      cordic_turn_q <= 1'b0;
      cordic_half_q <= 1'b0;
      cordic_iter_q <= {ITER_W{1'b0}};
    end else if (cordic_start) begin
      cordic_busy_q <= 1'b1;
      cordic_done_q <= 1'b0;
      cordic_turn_q <= 1'b1;
      cordic_flip_q <= cordic_ip[23];
      cordic_half_q <= 1'b0;
      cordic_iter_q <= {ITER_W{1'b0}};
    end else if (cordic_busy_q) begin
      cordic_half_q <= ~cordic_half_q;
      if (cordic_half_q) begin
        cordic_busy_q <= !last_iter;
        cordic_done_q <= last_iter;
        cordic_turn_q <= 1'b0;
        if (!cordic_turn_q) cordic_iter_q <= cordic_iter_q + 1'b1;
      end
    end else begin
      cordic_done_q <= 1'b0;
    end
  end

  wire [XY_W:0] xy_sum = {left_in, 1'b1} + {({XY_W{subtract}} ^ shifted), subtract};
  wire [ Z_W:0] z_sum = {cordic_z_q, 1'b1} + {({Z_W{y_neg}} ^ z_step), y_neg};
  wire          sum_unused = ^{xy_sum[0], z_sum[0]};

  always @(posedge clk) begin
    if (cordic_start) begin
      cordic_x_q <= {{(XY_W - 24) {cordic_ip[23]}}, cordic_ip};
      cordic_y_q <= {{(XY_W - 24) {cordic_qp[23]}}, cordic_qp};
      cordic_z_q <= ROUND;
    end else if (cordic_busy_q && (cordic_flip_q || !cordic_turn_q)) begin
      if (cordic_half_q) begin
        cordic_x_q <= xy_sum[XY_W:1];
        cordic_y_q <= cordic_hold_q;
        cordic_z_q <= z_sum[Z_W:1];
      end else begin
        cordic_hold_q <= xy_sum[XY_W:1];
      end
    end
  end

  // The angle starts at half an output LSB, so dropping the guard bits rounds
  assign cordic_theta = cordic_z_q[Z_W-1:GA_TRK_CORDIC_GUARD];
  assign cordic_done  = cordic_done_q;

endmodule
