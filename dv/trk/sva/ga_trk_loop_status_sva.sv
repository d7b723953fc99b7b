// =============================================================================
// ga_trk_loop_status_sva.sv : channel status store checks
// =============================================================================

module ga_trk_loop_status_sva #(
    parameter int CHANNELS = 48
) (
    input logic                clk,
    input logic                rst_n,
    input logic                status_clear,
    input logic                st_we,
    input logic [         5:0] st_chan,
    input logic [         2:0] st_state,
    input logic [         1:0] st_reason,
    input logic                st_outst,
    input logic [         5:0] sel_chan,
    input logic [         2:0] sel_state,
    input logic [         1:0] sel_reason,
    input logic                sel_outst,
    input logic [CHANNELS-1:0] loop_live,
    input logic [         5:0] regs_st_chan,
    input logic [         8:0] loop_st_data
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_LOST = 3'd4;

  logic sva_reset_seen = 1'b0;
  logic sva_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_reset_seen <= 1'b1;
  end

  assign sva_rst_n = rst_n & sva_reset_seen;

  // ---------------------------------------------------------------------------
  // Shadow of every channel's state, reason and outstanding bit
  // ---------------------------------------------------------------------------
  logic [2:0] sva_state [CHANNELS];
  logic [1:0] sva_reason[CHANNELS];
  logic       sva_outst [CHANNELS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || status_clear) begin
      for (int c = 0; c < CHANNELS; c++) begin
        sva_state[c]  <= ST_IDLE;
        sva_reason[c] <= 2'd0;
        sva_outst[c]  <= 1'b0;
      end
    end else if (st_we && int'(st_chan) < CHANNELS) begin
      sva_state[st_chan]  <= st_state;
      sva_reason[st_chan] <= st_reason;
      sva_outst[st_chan]  <= st_outst;
    end
  end

  wire sva_st_stopped = (st_state == ST_IDLE) || (st_state == ST_LOST);
  wire sva_sel_ok = int'(sel_chan) < CHANNELS;
  wire sva_read_ok = int'(regs_st_chan) < CHANNELS;

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  // The store keeps a reason only for a stopped channel and an outstanding
  // bit only for a live one.
  a_write_legal :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !st_we || ((st_state <= ST_LOST) &&
                 (sva_st_stopped ? !st_outst : (st_reason == 2'd0))));

  a_write_chan :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !st_we || (int'(st_chan) < CHANNELS));

  // ---------------------------------------------------------------------------
  // Reads against the shadow
  // ---------------------------------------------------------------------------
  a_sel_read :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !sva_sel_ok || ((sel_state == sva_state[sel_chan]) &&
                      (sel_reason == sva_reason[sel_chan]) &&
                      (sel_outst == sva_outst[sel_chan])));

  a_status_read :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_read_ok ? (loop_st_data == {sva_outst[regs_st_chan], 2'b00,
                                       sva_reason[regs_st_chan], 1'b0,
                                       sva_state[regs_st_chan]}) :
                    (loop_st_data == 9'd0));

  for (genvar gc = 0; gc < CHANNELS; gc++) begin : g_live
    a_live :
    assert property (@(posedge clk) disable iff (!sva_rst_n)
        loop_live[gc] == ((sva_state[gc] != ST_IDLE) && (sva_state[gc] != ST_LOST)));
  end

endmodule

bind ga_trk_loop_status ga_trk_loop_status_sva #(
    .CHANNELS(CHANNELS)
) u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .status_clear(status_clear),
    .st_we       (st_we),
    .st_chan     (st_chan),
    .st_state    (st_state),
    .st_reason   (st_reason),
    .st_outst    (st_outst),
    .sel_chan    (sel_chan),
    .sel_state   (sel_state),
    .sel_reason  (sel_reason),
    .sel_outst   (sel_outst),
    .loop_live   (loop_live),
    .regs_st_chan(regs_st_chan),
    .loop_st_data(loop_st_data)
);
