// =============================================================================
// ga_trk_buf_prop.sv : block buffer halves, handover and overrun
// =============================================================================

module ga_trk_buf_prop #(
    parameter integer BLOCK_WORDS = 128
) (
    input wire       clk,
    input wire       rst_n,
    input wire       regs_enable,
    input wire       corr_busy,
    input wire       corr_rd_req,
    input wire [7:0] corr_rd_addr,
    input wire       buf_rd_gnt,
    input wire       buf_blk_valid,
    input wire       buf_blk_half,
    input wire       buf_ovr,
    input wire       buf_halted,
    input wire       buf_ram_we,
    input wire [7:0] buf_ram_addr
);

  localparam integer LAST_WORD_I = BLOCK_WORDS - 1;
  localparam [6:0] LAST_WORD = LAST_WORD_I[6:0];

  // ---------------------------------------------------------------------------
  // Half under read and halt, from the ports
  // ---------------------------------------------------------------------------
  reg  read_half;
  reg  halt_seen;

  wire block_last = buf_ram_we && (buf_ram_addr[6:0] == LAST_WORD) && regs_enable;
  wire read_made = corr_rd_req && buf_rd_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_half <= 1'b0;
      halt_seen <= 1'b0;
    end else begin
      if (buf_blk_valid) read_half <= buf_blk_half;
      if (!regs_enable) halt_seen <= 1'b0;
      else if (buf_ovr) halt_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_read_half_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(corr_busy && buf_ram_we && (buf_ram_addr[7] == read_half)));

  a_read_in_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      !read_made || (corr_busy && (corr_rd_addr[7] == read_half)));

  a_block_end :
  assert property (@(posedge clk) disable iff (!rst_n) (buf_blk_valid || buf_ovr) == block_last);

  a_handover_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(buf_blk_valid && corr_busy));

  a_overrun_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !buf_ovr || corr_busy);

  a_halt_flag :
  assert property (@(posedge clk) disable iff (!rst_n) buf_halted == halt_seen);

  a_halt_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(halt_seen && buf_ram_we));

endmodule

bind ga_trk ga_trk_buf_prop #(
    .BLOCK_WORDS(BLOCK_WORDS)
) u_buf_prop (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .regs_enable  (regs_enable),
    .corr_busy    (corr_busy),
    .corr_rd_req  (corr_rd_req),
    .corr_rd_addr (corr_rd_addr),
    .buf_rd_gnt   (buf_rd_gnt),
    .buf_blk_valid(buf_blk_valid),
    .buf_blk_half (buf_blk_half),
    .buf_ovr      (buf_ovr),
    .buf_halted   (buf_halted),
    .buf_ram_we   (buf_ram_we),
    .buf_ram_addr (buf_ram_addr)
);
