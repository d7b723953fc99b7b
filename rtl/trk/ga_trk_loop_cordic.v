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
  localparam integer Z_W = GA_TRK_ANGLE_W;
  localparam integer ITER_W = 4;
  localparam [Z_W-1:0] QUARTER = 16'd16384;
  localparam integer LAST_ITER_I = GA_TRK_CORDIC_ITER - 1;
  localparam [ITER_W-1:0] LAST_ITER = LAST_ITER_I[ITER_W-1:0];

  // ---------------------------------------------------------------------------
  // Angle table
  // ---------------------------------------------------------------------------
  function [Z_W-1:0] angle;
    input [ITER_W-1:0] iter;
    begin
      case (iter)
        4'd0:    angle = 16'd8192;
        4'd1:    angle = 16'd4836;
        4'd2:    angle = 16'd2555;
        4'd3:    angle = 16'd1297;
        4'd4:    angle = 16'd651;
        4'd5:    angle = 16'd326;
        4'd6:    angle = 16'd163;
        4'd7:    angle = 16'd81;
        4'd8:    angle = 16'd41;
        4'd9:    angle = 16'd20;
        4'd10:   angle = 16'd10;
        4'd11:   angle = 16'd5;
        4'd12:   angle = 16'd3;
        4'd13:   angle = 16'd1;
        default: angle = 16'd0;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pre-rotation into the right half plane
  // ---------------------------------------------------------------------------
  wire signed [XY_W-1:0] start_ip = {{(XY_W - 24) {cordic_ip[23]}}, cordic_ip};
  wire signed [XY_W-1:0] start_qp = {{(XY_W - 24) {cordic_qp[23]}}, cordic_qp};

  reg signed  [XY_W-1:0] start_x;
  reg signed  [XY_W-1:0] start_y;
  reg         [ Z_W-1:0] start_z;

  always @(*) begin
    if (cordic_ip[23] && !cordic_qp[23]) begin
      start_x = start_qp;
      start_y = -start_ip;
      start_z = QUARTER;
    end else if (cordic_ip[23]) begin
      start_x = -start_qp;
      start_y = start_ip;
      start_z = -QUARTER;
    end else begin
      start_x = start_ip;
      start_y = start_qp;
      start_z = {Z_W{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Iterations
  // ---------------------------------------------------------------------------
  reg signed  [  XY_W-1:0] cordic_x_q;
  reg signed  [  XY_W-1:0] cordic_y_q;
  reg         [   Z_W-1:0] cordic_z_q;
  reg         [ITER_W-1:0] cordic_iter_q;
  reg                      cordic_busy_q;
  reg                      cordic_done_q;

  wire signed [  XY_W-1:0] x_shift = cordic_x_q >>> cordic_iter_q;
  wire signed [  XY_W-1:0] y_shift = cordic_y_q >>> cordic_iter_q;
  wire                     y_neg = cordic_y_q[XY_W-1];
  wire                     last_iter = (cordic_iter_q == LAST_ITER);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_busy_q <= 1'b0;
      cordic_done_q <= 1'b0;
      cordic_iter_q <= {ITER_W{1'b0}};
    end else if (cordic_clear) begin
      cordic_busy_q <= 1'b0;
      cordic_done_q <= 1'b0;
      cordic_iter_q <= {ITER_W{1'b0}};
    end else if (cordic_start) begin
      cordic_busy_q <= 1'b1;
      cordic_done_q <= 1'b0;
      cordic_iter_q <= {ITER_W{1'b0}};
    end else if (cordic_busy_q) begin
      cordic_busy_q <= !last_iter;
      cordic_done_q <= last_iter;
      cordic_iter_q <= cordic_iter_q + 1'b1;
    end else begin
      cordic_done_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cordic_start) begin
      cordic_x_q <= start_x;
      cordic_y_q <= start_y;
      cordic_z_q <= start_z;
    end else if (cordic_busy_q) begin
      if (y_neg) begin
        cordic_x_q <= cordic_x_q - y_shift;
        cordic_y_q <= cordic_y_q + x_shift;
        cordic_z_q <= cordic_z_q - angle(cordic_iter_q);
      end else begin
        cordic_x_q <= cordic_x_q + y_shift;
        cordic_y_q <= cordic_y_q - x_shift;
        cordic_z_q <= cordic_z_q + angle(cordic_iter_q);
      end
    end
  end

  assign cordic_theta = cordic_z_q;
  assign cordic_done  = cordic_done_q;

endmodule
