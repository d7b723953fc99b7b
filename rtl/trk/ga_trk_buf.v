// =============================================================================
// ga_trk_buf.v : sample packer and double block buffer
// =============================================================================

module ga_trk_buf #(
    parameter integer BLOCK_WORDS = 128
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        regs_enable,
    // sample bus
    input  wire        fe_valid,
    input  wire [ 1:0] fe_i,
    input  wire [ 1:0] fe_q,
    input  wire [47:0] fe_count,
    // correlator
    input  wire        corr_busy,
    input  wire        corr_rd_req,
    input  wire [ 7:0] corr_rd_addr,
    output wire        buf_rd_gnt,
    output wire [63:0] buf_rd_data,
    output wire        buf_blk_valid,
    output wire        buf_blk_half,
    output wire [47:0] buf_blk_start,
    // overrun
    output wire        buf_ovr,
    output wire        buf_halted,
    // block RAM
    output wire        buf_ram_en,
    output wire        buf_ram_we,
    output wire [ 7:0] buf_ram_addr,
    output wire [63:0] buf_ram_wdata,
    input  wire [63:0] buf_ram_rdata
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes
  // ---------------------------------------------------------------------------
  localparam integer WORD_W = GA_TRK_RAM_AW - 1;
  localparam integer LAST_WORD_N = BLOCK_WORDS - 1;
  localparam integer LAST_LANE_N = GA_TRK_LANES - 1;
  localparam [WORD_W-1:0] LAST_WORD = LAST_WORD_N[WORD_W-1:0];
  localparam [GA_TRK_LANE_W-1:0] LAST_LANE = LAST_LANE_N[GA_TRK_LANE_W-1:0];

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  reg [GA_TRK_LANE_W-1:0] buf_lane_q;
  reg [WORD_W-1:0] buf_word_q;
  reg buf_half_q;
  reg [GA_TRK_RAM_DW-1:0] buf_pack_q;
  reg [GA_TRK_COUNT_W-1:0] buf_start_q;
  reg buf_wr_q;
  reg buf_wr_last_q;
  reg [GA_TRK_RAM_AW-1:0] buf_wr_addr_q;
  reg buf_halted_q;

  wire [GA_TRK_SMP_W-1:0] buf_sample = {fe_i, fe_q};

  // ---------------------------------------------------------------------------
  // Sample acceptance
  // ---------------------------------------------------------------------------
  wire buf_take = fe_valid && regs_enable && !buf_halted_q;
  wire buf_word_end = buf_take && (buf_lane_q == LAST_LANE);
  wire buf_block_end = buf_word_end && (buf_word_q == LAST_WORD);
  wire buf_block_first = buf_take && (buf_lane_q == {GA_TRK_LANE_W{1'b0}}) &&
                         (buf_word_q == {WORD_W{1'b0}});

  // ---------------------------------------------------------------------------
  // Packer and counters
  // ---------------------------------------------------------------------------
  // Samples enter at the top and move down, so the first of 16 ends in bits
  // 3:0. The write cycle reads the full word while the next sample shifts in
  // at its closing edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_pack_q  <= {GA_TRK_RAM_DW{1'b0}};
      buf_start_q <= {GA_TRK_COUNT_W{1'b0}};
    end else if (buf_take) begin
      buf_pack_q <= {buf_sample, buf_pack_q[GA_TRK_RAM_DW-1:GA_TRK_SMP_W]};
      if (buf_block_first) buf_start_q <= fe_count;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_lane_q    <= {GA_TRK_LANE_W{1'b0}};
      buf_word_q    <= {WORD_W{1'b0}};
      buf_half_q    <= 1'b0;
      buf_wr_q      <= 1'b0;
      buf_wr_last_q <= 1'b0;
      buf_wr_addr_q <= {GA_TRK_RAM_AW{1'b0}};
    end else if (!regs_enable) begin
      buf_lane_q    <= {GA_TRK_LANE_W{1'b0}};
      buf_word_q    <= {WORD_W{1'b0}};
      buf_half_q    <= 1'b0;
      buf_wr_q      <= 1'b0;
      buf_wr_last_q <= 1'b0;
    end else begin
      buf_wr_q      <= buf_word_end;
      buf_wr_last_q <= buf_block_end;
      if (buf_take) buf_lane_q <= buf_lane_q + 1'b1;
      if (buf_word_end) begin
        buf_wr_addr_q <= {buf_half_q, buf_word_q};
        buf_word_q    <= buf_block_end ? {WORD_W{1'b0}} : buf_word_q + 1'b1;
      end
      if (buf_block_end) buf_half_q <= !buf_half_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Handover and overrun
  // ---------------------------------------------------------------------------
  // Both are decided in the write cycle of the last word. The start count
  // of the next block can only be taken at the closing edge of that cycle.
  wire buf_blk_done = buf_wr_last_q && regs_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_halted_q <= 1'b0;
    end else if (!regs_enable) begin
      buf_halted_q <= 1'b0;
    end else if (buf_blk_done && corr_busy) begin
      buf_halted_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  assign buf_ram_en    = buf_wr_q || corr_rd_req;
  assign buf_ram_we    = buf_wr_q;
  assign buf_ram_addr  = buf_wr_q ? buf_wr_addr_q : corr_rd_addr;
  assign buf_ram_wdata = buf_pack_q;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign buf_rd_gnt    = !buf_wr_q;
  assign buf_rd_data   = buf_ram_rdata;
  assign buf_blk_valid = buf_blk_done && !corr_busy;
  assign buf_blk_half  = buf_wr_addr_q[GA_TRK_RAM_AW-1];
  assign buf_blk_start = buf_start_q;
  assign buf_ovr       = buf_blk_done && corr_busy;
  assign buf_halted    = buf_halted_q;

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  generate
    if ((BLOCK_WORDS < 1) || (BLOCK_WORDS > GA_TRK_BLOCK_WORDS)) begin : g_bad_size
      // Elaboration stops here for an unsupported size.
      ga_trk_buf_size_unsupported u_missing ();
    end
  endgenerate

endmodule
