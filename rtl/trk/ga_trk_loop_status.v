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
  localparam integer FIELD_W = STATE_W + REASON_W + 1;
  localparam integer SLOT_W = 8;
  localparam integer LAST_CHAN_I = CHANNELS - 1;
  localparam [CHAN_W-1:0] LAST_CHAN = LAST_CHAN_I[CHAN_W-1:0];

  // ---------------------------------------------------------------------------
  // Per-channel state
  // ---------------------------------------------------------------------------
  // Each channel sits in an 8-bit slot, so a read by channel index is a plain
  // mux tree.
  wire [SLOT_W*CHANNELS-1:0] ch_status;

  genvar gc;
  generate
    for (gc = 0; gc < CHANNELS; gc = gc + 1) begin : g_chan
      reg [ STATE_W-1:0] state_q;
      reg [REASON_W-1:0] reason_q;
      reg                outst_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q  <= GA_TRK_ST_IDLE;
          reason_q <= GA_TRK_RS_NONE;
          outst_q  <= 1'b0;
        end else if (status_clear) begin
          state_q  <= GA_TRK_ST_IDLE;
          reason_q <= GA_TRK_RS_NONE;
          outst_q  <= 1'b0;
        end else if (st_we && st_chan == gc) begin
          state_q  <= st_state;
          reason_q <= st_reason;
          outst_q  <= st_outst;
        end
      end

      assign ch_status[gc*SLOT_W+:SLOT_W] = {
        {(SLOT_W - FIELD_W) {1'b0}}, outst_q, reason_q, state_q
      };
      assign loop_live[gc] = (state_q != GA_TRK_ST_IDLE) && (state_q != GA_TRK_ST_LOST);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------
  wire [SLOT_W-1:0] sel_slot = ch_status[sel_chan*SLOT_W+:SLOT_W];

  assign sel_state  = sel_slot[STATE_W-1:0];
  assign sel_reason = sel_slot[STATE_W+:REASON_W];
  assign sel_outst  = sel_slot[FIELD_W-1];

  wire              st_read_ok = (regs_st_chan <= LAST_CHAN);
  wire [SLOT_W-1:0] st_read = ch_status[regs_st_chan*SLOT_W+:SLOT_W];

  assign loop_st_data = st_read_ok ?
      {st_read[FIELD_W-1], 2'b00, st_read[STATE_W+:REASON_W], 1'b0, st_read[STATE_W-1:0]} : 9'd0;

  wire status_unused = ^{sel_slot[SLOT_W-1:FIELD_W], st_read[SLOT_W-1:FIELD_W]};

endmodule
