// =============================================================================
// ga_trk_loop_coef.v : coefficient set store of the loop engine
// =============================================================================

module ga_trk_loop_coef (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         coef_free,
    // coefficient port
    input  wire         regs_cf_req,
    input  wire         regs_cf_we,
    input  wire [  4:0] regs_cf_addr,
    input  wire [ 31:0] regs_cf_wdata,
    output wire         loop_cf_gnt,
    output wire [ 31:0] loop_cf_rdata,
    // set in use
    input  wire [  1:0] coef_sel,
    output wire [255:0] coef_data
);

  `include "ga_trk_defs.vh"

  localparam integer DATA_W = GA_TRK_CF_DATA_W;
  localparam integer SETS = 4;
  localparam integer WORDS = 8;
  localparam integer ALL = SETS * WORDS;

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  // A write waits until the engine is between entries, so one update never
  // sees two values of a word. Reads are taken at once.
  wire coef_gnt = regs_cf_req && (!regs_cf_we || coef_free);
  wire coef_write = coef_gnt && regs_cf_we;

  // ---------------------------------------------------------------------------
  // Words
  // ---------------------------------------------------------------------------
  wire [ALL*DATA_W-1:0] coef_flat;

  genvar word;
  generate
    for (word = 0; word < ALL; word = word + 1) begin : g_word
      localparam [GA_TRK_CF_ADDR_W-1:0] ADDR = word[GA_TRK_CF_ADDR_W-1:0];
      reg [DATA_W-1:0] coef_word_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          coef_word_q <= {DATA_W{1'b0}};
        end else if (coef_write && (regs_cf_addr == ADDR)) begin
          coef_word_q <= regs_cf_wdata;
        end
      end

      assign coef_flat[word*DATA_W+:DATA_W] = coef_word_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  reg [DATA_W-1:0] coef_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_rdata_q <= {DATA_W{1'b0}};
    end else if (coef_gnt && !regs_cf_we) begin
      coef_rdata_q <= coef_flat[regs_cf_addr*DATA_W+:DATA_W];
    end
  end

  assign loop_cf_gnt   = coef_gnt;
  assign loop_cf_rdata = coef_rdata_q;
  assign coef_data     = coef_flat[coef_sel*GA_TRK_COEF_W+:GA_TRK_COEF_W];

endmodule
