// =============================================================================
// ga_trk_loop_ctl_sva.sv : control RAM port and row write checks
// =============================================================================

module ga_trk_loop_ctl_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       ctl_clear,
    input logic       corr_ctl_req,
    input logic [7:0] corr_ctl_addr,
    input logic       loop_ctl_gnt,
    input logic       loop_ctl_ram_en,
    input logic       loop_ctl_ram_we,
    input logic [7:0] loop_ctl_ram_addr,
    input logic [5:0] eng_chan,
    input logic [1:0] eng_kind,
    input logic       write_run,
    input logic       ctl1_got
);

  localparam logic [1:0] KIND_START = 2'd1;

  logic sva_reset_seen = 1'b0;
  logic sva_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_reset_seen <= 1'b1;
  end

  assign sva_rst_n = rst_n & sva_reset_seen;

  wire sva_read = loop_ctl_ram_en && !loop_ctl_ram_we;
  wire sva_write = loop_ctl_ram_en && loop_ctl_ram_we;

  // ---------------------------------------------------------------------------
  // Port
  // ---------------------------------------------------------------------------
  a_gnt_read :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !loop_ctl_gnt || (sva_read && loop_ctl_ram_addr == corr_ctl_addr));

  a_engine_chan :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(loop_ctl_ram_en && !loop_ctl_gnt) || (loop_ctl_ram_addr[7:2] == eng_chan));

  a_write_rows :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !sva_write || (loop_ctl_ram_addr[1:0] <= 2'd2));

  // ---------------------------------------------------------------------------
  // Row 1 merge
  // ---------------------------------------------------------------------------
  // Row 1 of a command, an entry or an update is merged from the RAM output,
  // so its write follows a read of the same row in the cycle before.
  a_row1_merge_fresh :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_write && loop_ctl_ram_addr[1:0] == 2'd1 && eng_kind != KIND_START |->
      $past(sva_read && !loop_ctl_gnt) && ($past(loop_ctl_ram_addr) == loop_ctl_ram_addr));

  // An update has its CONFIG sets from row 1 before it writes any row.
  a_update_row1_first :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(sva_write && write_run && eng_kind == 2'd0) || ctl1_got);

endmodule

bind ga_trk_loop_ctl ga_trk_loop_ctl_sva u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_clear        (ctl_clear),
    .corr_ctl_req     (corr_ctl_req),
    .corr_ctl_addr    (corr_ctl_addr),
    .loop_ctl_gnt     (loop_ctl_gnt),
    .loop_ctl_ram_en  (loop_ctl_ram_en),
    .loop_ctl_ram_we  (loop_ctl_ram_we),
    .loop_ctl_ram_addr(loop_ctl_ram_addr),
    .eng_chan         (eng_chan),
    .eng_kind         (eng_kind),
    .write_run        (write_run),
    .ctl1_got         (ctl1_got)
);
