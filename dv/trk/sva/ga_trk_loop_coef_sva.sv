// =============================================================================
// ga_trk_loop_coef_sva.sv : coefficient port and coefficient row checks
// =============================================================================

module ga_trk_loop_coef_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        eng_idle,
    input logic        coef_ready,
    input logic        regs_cf_req,
    input logic        regs_cf_we,
    input logic [ 4:0] regs_cf_addr,
    input logic [31:0] regs_cf_wdata,
    input logic        loop_cf_gnt,
    input logic [31:0] loop_cf_rdata,
    input logic        path_ram_en,
    input logic        path_ram_we,
    input logic [ 7:0] path_ram_addr,
    input logic        loop_st_ram_en,
    input logic        loop_st_ram_we,
    input logic [ 7:0] loop_st_ram_addr,
    input logic [63:0] loop_st_ram_rdata
);

  localparam int WAIT_MAX = 200;
  localparam logic [2:0] CF_BASE = 3'b110;

  logic sva_reset_seen = 1'b0;
  logic sva_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_reset_seen <= 1'b1;
  end

  assign sva_rst_n = rst_n & sva_reset_seen;

  // ---------------------------------------------------------------------------
  // Shadow of the 32 words
  // ---------------------------------------------------------------------------
  // Every word reads as zero after reset and then as its last granted write.
  // A read of a coefficient row by the port or by the engine returns the
  // shadow word in the next cycle.
  logic [31:0] sva_word     [32];
  logic        sva_port_rd;
  logic        sva_path_rd;
  logic [ 4:0] sva_rd_addr;
  int unsigned sva_wait;

  wire         sva_gnt_write = loop_cf_gnt && regs_cf_we;
  wire         sva_path_cf = path_ram_en && !path_ram_we && path_ram_addr[7:5] == CF_BASE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < 32; w++) sva_word[w] <= '0;
      sva_port_rd <= 1'b0;
      sva_path_rd <= 1'b0;
      sva_rd_addr <= '0;
      sva_wait    <= 0;
    end else begin
      if (sva_gnt_write) sva_word[regs_cf_addr] <= regs_cf_wdata;
      sva_port_rd <= loop_cf_gnt && !regs_cf_we;
      sva_path_rd <= sva_path_cf;
      if (loop_cf_gnt) begin
        sva_rd_addr <= regs_cf_addr;
      end else if (sva_path_cf) begin
        sva_rd_addr <= path_ram_addr[4:0];
      end
      sva_wait <= (regs_cf_req && !loop_cf_gnt) ? sva_wait + 1 : 0;
    end
  end

  a_port_read_data :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !sva_port_rd || (loop_cf_rdata == sva_word[sva_rd_addr]));

  a_path_read_data :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !sva_path_rd || (loop_st_ram_rdata[31:0] == sva_word[sva_rd_addr]));

  // ---------------------------------------------------------------------------
  // Grant rules
  // ---------------------------------------------------------------------------
  a_gnt_req :
  assert property (@(posedge clk) disable iff (!sva_rst_n) !loop_cf_gnt || regs_cf_req);

  a_write_between :
  assert property (@(posedge clk) disable iff (!sva_rst_n) !sva_gnt_write || eng_idle);

  a_gnt_ram_free :
  assert property (@(posedge clk) disable iff (!sva_rst_n) !loop_cf_gnt || !path_ram_en);

  a_gnt_ready :
  assert property (@(posedge clk) disable iff (!sva_rst_n) !loop_cf_gnt || coef_ready);

  a_gnt_access :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !loop_cf_gnt || (loop_st_ram_en && loop_st_ram_we == regs_cf_we &&
                       loop_st_ram_addr == {CF_BASE, regs_cf_addr}));

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!sva_rst_n) sva_wait <= WAIT_MAX);

  // The engine stays off the RAM while the rows are cleared.
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!sva_rst_n) coef_ready || !path_ram_en);

endmodule

bind ga_trk_loop_coef ga_trk_loop_coef_sva u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .eng_idle         (eng_idle),
    .coef_ready       (coef_ready),
    .regs_cf_req      (regs_cf_req),
    .regs_cf_we       (regs_cf_we),
    .regs_cf_addr     (regs_cf_addr),
    .regs_cf_wdata    (regs_cf_wdata),
    .loop_cf_gnt      (loop_cf_gnt),
    .loop_cf_rdata    (loop_cf_rdata),
    .path_ram_en      (path_ram_en),
    .path_ram_we      (path_ram_we),
    .path_ram_addr    (path_ram_addr),
    .loop_st_ram_en   (loop_st_ram_en),
    .loop_st_ram_we   (loop_st_ram_we),
    .loop_st_ram_addr (loop_st_ram_addr),
    .loop_st_ram_rdata(loop_st_ram_rdata)
);
