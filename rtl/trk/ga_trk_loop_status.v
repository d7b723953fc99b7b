// =============================================================================
// ga_trk_loop_status.v : channel states, live vector and status reads
// =============================================================================

module ga_trk_loop_status #(
    parameter integer CHANNELS = 48
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                status_clear,
    input  wire                st_we,
    input  wire [         5:0] st_chan,
    input  wire [         2:0] st_state,
    input  wire [         1:0] st_reason,
    input  wire                st_outst,
    input  wire [         5:0] sel_chan,
    output wire [         2:0] sel_state,
    output wire [         1:0] sel_reason,
    output wire                sel_outst,
    output wire [CHANNELS-1:0] loop_live,
    input  wire [         5:0] regs_st_chan,
    output wire [         8:0] loop_st_data
);

  `include "ga_trk_defs.vh"

  localparam integer CHAN_W = GA_TRK_CHAN_W;
  localparam integer STATE_W = GA_TRK_STATE_W;
  localparam integer REASON_W = GA_TRK_REASON_W;
  localparam integer CODE_W = 4;
  localparam integer REST_W = CODE_W - 1;
  localparam integer LAST_CHAN_I = CHANNELS - 1;
  localparam [CHAN_W-1:0] LAST_CHAN = LAST_CHAN_I[CHAN_W-1:0];
  localparam [CODE_W-1:0] CODE_IDLE = 4'b0000;

  // ---------------------------------------------------------------------------
  // Status code
  // ---------------------------------------------------------------------------
  // A live channel (WAIT, PULL_IN, TRACK) has no reason, and a stopped one
  // (IDLE, LOST) has no outstanding command, so 4 bits hold a status:
  // {1, state[1:0], outstanding} when live, {0, LOST, reason} when stopped.
  // Bit 3 is the live bit.
  function [CODE_W-1:0] encode;
    input [STATE_W-1:0] state;
    input [REASON_W-1:0] reason;
    input outst;
    begin
      if (state == GA_TRK_ST_IDLE || state == GA_TRK_ST_LOST) begin
        encode = {1'b0, state == GA_TRK_ST_LOST, reason};
      end else begin
        encode = {1'b1, state[1:0], outst};
      end
    end
  endfunction

  function [STATE_W-1:0] code_state;
    input [CODE_W-1:1] code;
    begin
      if (code[3]) begin
        code_state = {1'b0, code[2:1]};
      end else begin
        code_state = code[2] ? GA_TRK_ST_LOST : GA_TRK_ST_IDLE;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-channel codes
  // ---------------------------------------------------------------------------
  // Bit 3 of every code is kept in one vector that is the loop_live port
  // itself, and bits 2:0 in another. A wire that holds a whole code would
  // alias part of the port, which costs a buffer per channel.
  wire [CODE_W-1:0] st_code = encode(st_state, st_reason, st_outst);
  reg [CHANNELS-1:0] live_q;
  reg [REST_W*CHANNELS-1:0] rest_q;

  genvar gc;
  generate
    for (gc = 0; gc < CHANNELS; gc = gc + 1) begin : g_chan
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          {live_q[gc], rest_q[gc*REST_W+:REST_W]} <= CODE_IDLE;
        end else if (status_clear) begin
          {live_q[gc], rest_q[gc*REST_W+:REST_W]} <= CODE_IDLE;
        end else if (st_we && st_chan == gc) begin
          {live_q[gc], rest_q[gc*REST_W+:REST_W]} <= st_code;
        end
      end
    end
  endgenerate

  assign loop_live = live_q;

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------
  wire [CODE_W-1:0] sel_code = {live_q[sel_chan], rest_q[sel_chan*REST_W+:REST_W]};

  assign sel_state  = code_state(sel_code[CODE_W-1:1]);
  assign sel_reason = sel_code[3] ? GA_TRK_RS_NONE : sel_code[1:0];
  assign sel_outst  = sel_code[3] & sel_code[0];

  wire                st_read_ok = (regs_st_chan <= LAST_CHAN);
  wire [  CODE_W-1:0] st_read = {live_q[regs_st_chan], rest_q[regs_st_chan*REST_W+:REST_W]};
  wire [REASON_W-1:0] st_read_reason = st_read[3] ? GA_TRK_RS_NONE : st_read[1:0];

  wire [ STATE_W-1:0] st_read_state = code_state(st_read[CODE_W-1:1]);

  assign loop_st_data = st_read_ok ?
      {st_read[3] & st_read[0], 2'b00, st_read_reason, 1'b0, st_read_state} : 9'd0;

endmodule
