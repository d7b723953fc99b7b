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
  // The turn into the right half plane for a negative IP is one extra step
  // on the same adders, with x and y cleared on the left, no shift and a
  // quarter cycle for the angle.
  reg signed  [  XY_W-1:0] cordic_x_q;
  reg signed  [  XY_W-1:0] cordic_y_q;
  reg         [   Z_W-1:0] cordic_z_q;
  reg         [ITER_W-1:0] cordic_iter_q;
  reg                      cordic_turn_q;
  reg                      cordic_busy_q;
  reg                      cordic_done_q;

  wire signed [  XY_W-1:0] x_shift = cordic_x_q >>> cordic_iter_q;
  wire signed [  XY_W-1:0] y_shift = cordic_y_q >>> cordic_iter_q;
  wire signed [  XY_W-1:0] x_left = cordic_turn_q ? {XY_W{1'b0}} : cordic_x_q;
  wire signed [  XY_W-1:0] y_left = cordic_turn_q ? {XY_W{1'b0}} : cordic_y_q;
  wire        [   Z_W-1:0] z_step = cordic_turn_q ? QUARTER : angle(cordic_iter_q);
  wire                     y_neg = cordic_y_q[XY_W-1];
  wire                     last_iter = (cordic_iter_q == LAST_ITER) && !cordic_turn_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_busy_q <= 1'b0;
      cordic_done_q <= 1'b0;
      cordic_turn_q <= 1'b0;
      cordic_iter_q <= {ITER_W{1'b0}};
    end else if (cordic_clear) begin
      cordic_busy_q <= 1'b0;
      cordic_done_q <= 1'b0;
      cordic_turn_q <= 1'b0;
      cordic_iter_q <= {ITER_W{1'b0}};
    end else if (cordic_start) begin
      cordic_busy_q <= 1'b1;
      cordic_done_q <= 1'b0;
      cordic_turn_q <= cordic_ip[23];
      cordic_iter_q <= {ITER_W{1'b0}};
    end else if (cordic_busy_q) begin
      cordic_busy_q <= !last_iter;
      cordic_done_q <= last_iter;
      cordic_turn_q <= 1'b0;
      if (!cordic_turn_q) cordic_iter_q <= cordic_iter_q + 1'b1;
    end else begin
      cordic_done_q <= 1'b0;
    end
  end

  // One adder per coordinate, with the operand inverted for a subtraction and
  // the carry in on an extra low bit
  wire [XY_W:0] x_sum = {x_left, 1'b1} + {({XY_W{y_neg}} ^ y_shift), y_neg};
  wire [XY_W:0] y_sum = {y_left, 1'b1} + {({XY_W{~y_neg}} ^ x_shift), ~y_neg};
  wire [ Z_W:0] z_sum = {cordic_z_q, 1'b1} + {({Z_W{y_neg}} ^ z_step), y_neg};
  wire          sum_unused = ^{x_sum[0], y_sum[0], z_sum[0]};

  always @(posedge clk) begin
    if (cordic_start) begin
      cordic_x_q <= {{(XY_W - 24) {cordic_ip[23]}}, cordic_ip};
      cordic_y_q <= {{(XY_W - 24) {cordic_qp[23]}}, cordic_qp};
      cordic_z_q <= ROUND;
    end else if (cordic_busy_q) begin
      cordic_x_q <= x_sum[XY_W:1];
      cordic_y_q <= y_sum[XY_W:1];
      cordic_z_q <= z_sum[Z_W:1];
    end
  end

  // The angle starts at half an output LSB, so dropping the guard bits rounds
  assign cordic_theta = cordic_z_q[Z_W-1:GA_TRK_CORDIC_GUARD];
  assign cordic_done  = cordic_done_q;

endmodule
