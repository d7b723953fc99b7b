// =============================================================================
// ga_trk_regs_coef_sva.sv : coefficient write buffer checks
// =============================================================================

module ga_trk_regs_coef_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic        regs_access,
    input logic        regs_write,
    input logic        regs_sel_coef,
    input logic [ 4:0] regs_index,
    input logic        regs_coef_ready,
    input logic        regs_spacing_bad,
    input logic        regs_cf_req,
    input logic        regs_cf_we,
    input logic [ 4:0] regs_cf_addr,
    input logic [31:0] regs_cf_wdata,
    input logic        loop_cf_gnt,
    input logic        regs_cf_ret_q
);

  // ---------------------------------------------------------------------------
  // Word fields, from the interface datasheet
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam logic [7:0][31:0] FIELDS = '{
    32'h0000_0000, 32'h0000_FFFF, 32'hFFFF_FF1F, 32'h3FFF_FFFF,
    32'h711F_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF
  };
  // verilog_format: on

  wire  [ 4:0] sva_spacing = pwdata[20:16];
  wire         sva_coef_access = regs_access && regs_sel_coef;
  wire         sva_spacing_bad = regs_index[2:0] == 3'd3 && (sva_spacing < 5'd2 || sva_spacing > 5'd16);
  wire         sva_write = regs_write && regs_sel_coef && !regs_spacing_bad;

  logic        sva_write_last;
  logic [36:0] sva_write_fields;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_write_last <= 1'b0;
    end else begin
      sva_write_last <= sva_write;
    end
  end

  always_ff @(posedge clk) sva_write_fields <= {regs_index, pwdata & FIELDS[regs_index[2:0]]};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  a_spacing_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_coef_access && pwrite |-> regs_spacing_bad == sva_spacing_bad);

  a_write_into_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sva_write |-> !regs_cf_req);

  a_write_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_write_last |-> regs_cf_req && regs_cf_we &&
          {regs_cf_addr, regs_cf_wdata} == sva_write_fields);

  a_read_with_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_coef_access && !pwrite && regs_coef_ready |-> regs_cf_ret_q && !regs_cf_req);

  a_read_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_cf_ret_q |-> sva_coef_access && !pwrite);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) loop_cf_gnt |-> regs_cf_req);

endmodule

bind ga_trk_regs ga_trk_regs_coef_sva u_coef_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .pwrite          (pwrite),
    .pwdata          (pwdata),
    .regs_access     (regs_access),
    .regs_write      (regs_write),
    .regs_sel_coef   (regs_sel_coef),
    .regs_index      (regs_index),
    .regs_coef_ready (regs_coef_ready),
    .regs_spacing_bad(regs_spacing_bad),
    .regs_cf_req     (regs_cf_req),
    .regs_cf_we      (regs_cf_we),
    .regs_cf_addr    (regs_cf_addr),
    .regs_cf_wdata   (regs_cf_wdata),
    .loop_cf_gnt     (loop_cf_gnt),
    .regs_cf_ret_q   (regs_cf_ret_q)
);
