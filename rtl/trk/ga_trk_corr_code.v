// =============================================================================
// ga_trk_corr_code.v : C/A generator with a four-chip window
// =============================================================================

module ga_trk_corr_code (
    input  wire       clk,
    input  wire       rst_n,
    // slot load
    input  wire       code_load,
    input  wire       code_start,
    input  wire       code_back2,
    input  wire [9:0] code_g1_in,
    input  wire [9:0] code_g2_in,
    // chip steps
    input  wire       code_adv,
    input  wire [1:0] code_step,
    // window and state
    output wire [3:0] code_window,
    output wire [9:0] code_g1,
    output wire [9:0] code_g2
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  // Bit i-1 of a register is stage i, and the chip is stage 10 of G1 xor
  // stage 10 of G2, as in the acquisition engine.
  localparam [GA_TRK_G_W-1:0] CODE_G1_INIT = {GA_TRK_G_W{1'b1}};
  localparam [GA_TRK_G_W-1:0] CODE_G1_TAPS = 10'b10_0000_0100;
  localparam [GA_TRK_G_W-1:0] CODE_G2_TAPS = 10'b11_1010_0110;

  localparam integer CODE_TOP = GA_TRK_G_W - 1;

  // ---------------------------------------------------------------------------
  // Shift functions
  // ---------------------------------------------------------------------------
  function automatic [GA_TRK_G_W-1:0] code_fwd;
    input [GA_TRK_G_W-1:0] state;
    input [GA_TRK_G_W-1:0] taps;
    begin
      code_fwd = {state[CODE_TOP-1:0], ^(state & taps)};
    end
  endfunction

  // Stage 10 is always a tap, so the old stage 10 follows from the new
  // stage 1 and the other old stages.
  function automatic [GA_TRK_G_W-1:0] code_back;
    input [GA_TRK_G_W-1:0] state;
    input [CODE_TOP-1:0] taps_low;
    begin
      code_back = {state[0] ^ (^(state[CODE_TOP:1] & taps_low)), state[CODE_TOP:1]};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Generator state of chip code_chip - 1
  // ---------------------------------------------------------------------------
  reg  [GA_TRK_G_W-1:0] code_g1_q;
  reg  [GA_TRK_G_W-1:0] code_g2_q;

  wire [GA_TRK_G_W-1:0] code_g1_b1;
  wire [GA_TRK_G_W-1:0] code_g2_b1;
  wire [GA_TRK_G_W-1:0] code_g1_b2;
  wire [GA_TRK_G_W-1:0] code_g2_b2;

  // Start-up from chip 0
  assign code_g1_b1 = code_back(CODE_G1_INIT, CODE_G1_TAPS[CODE_TOP-1:0]);
  assign code_g2_b1 = code_back(code_g2_in, CODE_G2_TAPS[CODE_TOP-1:0]);
  assign code_g1_b2 = code_back(code_g1_b1, CODE_G1_TAPS[CODE_TOP-1:0]);
  assign code_g2_b2 = code_back(code_g2_b1, CODE_G2_TAPS[CODE_TOP-1:0]);

  // The steps are taken inside the block, so that no net of the design
  // carries a shifted copy of the state.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_g1_q <= CODE_G1_INIT;
      code_g2_q <= {GA_TRK_G_W{1'b0}};
    end else if (code_start) begin
      code_g1_q <= code_back2 ? code_g1_b2 : code_g1_b1;
      code_g2_q <= code_back2 ? code_g2_b2 : code_g2_b1;
    end else if (code_load) begin
      code_g1_q <= code_g1_in;
      code_g2_q <= code_g2_in;
    end else if (code_adv) begin
      case (code_step)
        2'd1: begin
          code_g1_q <= code_fwd(code_g1_q, CODE_G1_TAPS);
          code_g2_q <= code_fwd(code_g2_q, CODE_G2_TAPS);
        end
        2'd2: begin
          code_g1_q <= code_fwd(code_fwd(code_g1_q, CODE_G1_TAPS), CODE_G1_TAPS);
          code_g2_q <= code_fwd(code_fwd(code_g2_q, CODE_G2_TAPS), CODE_G2_TAPS);
        end
        default: begin
          code_g1_q <= code_g1_q;
          code_g2_q <= code_g2_q;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Chips code_chip - 1 to code_chip + 2
  // ---------------------------------------------------------------------------
  // Stage 10 after s steps is stage 10 - s now.
  assign code_window = {
    code_g1_q[CODE_TOP-3] ^ code_g2_q[CODE_TOP-3],
    code_g1_q[CODE_TOP-2] ^ code_g2_q[CODE_TOP-2],
    code_g1_q[CODE_TOP-1] ^ code_g2_q[CODE_TOP-1],
    code_g1_q[CODE_TOP] ^ code_g2_q[CODE_TOP]
  };

  assign code_g1 = code_g1_q;
  assign code_g2 = code_g2_q;

endmodule
