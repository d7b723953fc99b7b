// =============================================================================
// ga_sram_1p.v : single-port SRAM wrapper
// =============================================================================

module ga_sram_1p #(
    parameter integer AW = 9,
    parameter integer DW = 64
) (
    input  wire          clk,
    input  wire          ram_en,
    input  wire          ram_we,
    input  wire [AW-1:0] ram_addr,
    input  wire [DW-1:0] ram_wdata,
    output wire [DW-1:0] ram_rdata
);

`ifdef GA_SRAM_MACRO

  // ---------------------------------------------------------------------------
  // IHP SG13G2 macros
  // ---------------------------------------------------------------------------
  // BIST port tied off, A_DLY at its recommended value of 1.
  wire ram_ren = ram_en & ~ram_we;
  wire ram_wen = ram_en & ram_we;

  generate
    if (AW == 12 && DW == 16) begin : g_4096x16
      RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({16{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({12{1'b0}}),
          .A_BIST_DIN ({16{1'b0}}),
          .A_BIST_BM  ({16{1'b0}})
      );
    end else if (AW == 9 && DW == 64) begin : g_512x64
      RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({64{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({9{1'b0}}),
          .A_BIST_DIN ({64{1'b0}}),
          .A_BIST_BM  ({64{1'b0}})
      );
    end else if (AW == 8 && DW == 64) begin : g_256x64
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({64{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({8{1'b0}}),
          .A_BIST_DIN ({64{1'b0}}),
          .A_BIST_BM  ({64{1'b0}})
      );
    end else if (AW == 6 && DW == 64) begin : g_64x64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({64{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({6{1'b0}}),
          .A_BIST_DIN ({64{1'b0}}),
          .A_BIST_BM  ({64{1'b0}})
      );
    end else if (AW == 10 && DW == 48) begin : g_1024x48
      RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro_lo (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata[31:0]),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata[31:0]),
          .A_BM       ({32{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({10{1'b0}}),
          .A_BIST_DIN ({32{1'b0}}),
          .A_BIST_BM  ({32{1'b0}})
      );
      RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro_hi (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata[47:32]),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata[47:32]),
          .A_BM       ({16{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({10{1'b0}}),
          .A_BIST_DIN ({16{1'b0}}),
          .A_BIST_BM  ({16{1'b0}})
      );
    end else if (AW == 9 && DW == 72) begin : g_512x72
      RM_IHPSG13_1P_512x64_c2_bm_bist u_macro_lo (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata[63:0]),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata[63:0]),
          .A_BM       ({64{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({9{1'b0}}),
          .A_BIST_DIN ({64{1'b0}}),
          .A_BIST_BM  ({64{1'b0}})
      );
      RM_IHPSG13_1P_512x8_c3_bm_bist u_macro_hi (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata[71:64]),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata[71:64]),
          .A_BM       ({8{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({9{1'b0}}),
          .A_BIST_DIN ({8{1'b0}}),
          .A_BIST_BM  ({8{1'b0}})
      );
    end else begin : g_no_macro
      // Elaboration stops here for a size with no macro behind it.
      ga_sram_1p_size_has_no_macro u_missing ();
    end
  endgenerate

`else

  // ---------------------------------------------------------------------------
  // Behavioural model
  // ---------------------------------------------------------------------------
  // Contents are never reset, so an unwritten word reads as X in four-state
  // simulation and as random data in Verilator. Read data changes only on a
  // read and holds through writes and idle cycles, as on the macro.
  localparam integer DEPTH = 1 << AW;

  reg [DW-1:0] ram_mem     [0:DEPTH-1];
  reg [DW-1:0] ram_rdata_q;

  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        ram_mem[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata_q <= ram_mem[ram_addr];
      end
    end
  end

  assign ram_rdata = ram_rdata_q;

`endif

endmodule
