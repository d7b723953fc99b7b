// =============================================================================
// ga_trk_regs_coef.v : coefficient write buffer and port to the loop engine
// =============================================================================

module ga_trk_regs_coef (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire        regs_access,
    input  wire        regs_write,
    input  wire        regs_sel_coef,
    input  wire [ 4:0] regs_index,
    input  wire [ 2:0] regs_next_word,
    output wire        regs_coef_ready,
    output wire        regs_spacing_bad,
    output wire [31:0] regs_coef_rdata,
    // coefficient port
    output wire        regs_cf_req,
    output wire        regs_cf_we,
    output wire [ 4:0] regs_cf_addr,
    output wire [31:0] regs_cf_wdata,
    input  wire        loop_cf_gnt,
    input  wire [31:0] loop_cf_rdata
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes and fields
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer DATA_W      = GA_TRK_CF_DATA_W;
  localparam integer SPACING_LSB = 16;

  localparam [GA_TRK_SPACING_W-1:0] SPACING_MIN = 5'd2;
  localparam [GA_TRK_SPACING_W-1:0] SPACING_MAX = 5'd16;
  localparam [2:0]                  WORD_3      = 3'd3;

  // Bits of each coefficient word that hold a field, words 7 down to 0
  localparam [GA_TRK_COEF_W-1:0] COEF_MASK = {
    32'h0000_0000, 32'h0000_FFFF, 32'hFFFF_FF1F, 32'h3FFF_FFFF,
    32'h711F_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF
  };
  // verilog_format: on

  reg                         regs_spacing_bad_q;
  reg                         regs_cf_valid_q;
  reg                         regs_cf_we_q;
  reg  [GA_TRK_CF_ADDR_W-1:0] regs_cf_addr_q;
  reg  [          DATA_W-1:0] regs_cf_data_q;
  reg                         regs_cf_ret_q;

  // ---------------------------------------------------------------------------
  // Write checks
  // ---------------------------------------------------------------------------
  wire [                 2:0] regs_coef_word = regs_index[2:0];
  wire [GA_TRK_SPACING_W-1:0] regs_spacing = pwdata[SPACING_LSB+:GA_TRK_SPACING_W];
  wire [          DATA_W-1:0] regs_coef_mask = COEF_MASK[regs_coef_word*DATA_W+:DATA_W];

  // The SPACING check is registered from the setup phase, in which APB
  // already drives paddr and pwdata.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_spacing_bad_q <= 1'b0;
    end else begin
      regs_spacing_bad_q <= (regs_next_word == WORD_3) &&
                            ((regs_spacing < SPACING_MIN) || (regs_spacing > SPACING_MAX));
    end
  end

  assign regs_spacing_bad = regs_spacing_bad_q;

  // ---------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------
  // The sets are held by the loop engine. A COEF write is buffered and
  // completes at once unless the buffer is still full, and the loop engine
  // applies it between two of its entries. A read is sent once the buffer
  // is empty and completes in the cycle after its grant with the word.
  //
  // An access only completes into an empty buffer, so the request fields
  // follow the bus while the buffer is empty and hold once it is full.
  wire regs_coef_access = regs_access && regs_sel_coef;
  wire regs_coef_write = regs_write && regs_sel_coef && !regs_spacing_bad_q;
  wire regs_coef_read = regs_coef_access && !pwrite && !regs_cf_valid_q && !regs_cf_ret_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cf_valid_q <= 1'b0;
      regs_cf_we_q    <= 1'b0;
      regs_cf_addr_q  <= {GA_TRK_CF_ADDR_W{1'b0}};
      regs_cf_data_q  <= {DATA_W{1'b0}};
      regs_cf_ret_q   <= 1'b0;
    end else begin
      regs_cf_ret_q <= regs_cf_valid_q && loop_cf_gnt && !regs_cf_we_q;
      if (!regs_cf_valid_q) begin
        regs_cf_valid_q <= regs_coef_write || regs_coef_read;
        regs_cf_we_q    <= pwrite;
        regs_cf_addr_q  <= regs_index;
        regs_cf_data_q  <= pwdata & regs_coef_mask;
      end else if (loop_cf_gnt) begin
        regs_cf_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign regs_coef_ready = pwrite ? (!regs_cf_valid_q || regs_spacing_bad_q) : regs_cf_ret_q;
  assign regs_coef_rdata = {DATA_W{regs_sel_coef}} & loop_cf_rdata;
  assign regs_cf_req     = regs_cf_valid_q;
  assign regs_cf_we      = regs_cf_we_q;
  assign regs_cf_addr    = regs_cf_addr_q;
  assign regs_cf_wdata   = regs_cf_data_q;

endmodule
