// =============================================================================
// ga_fe_sva.sv : front-end assertions
// =============================================================================

module ga_fe_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        fe_valid,
    input logic [47:0] fe_count,
    input logic        cap_fe_run,
    input logic        fe_smp_valid,
    input logic [47:0] fe_tag,
    input logic        fe_valid_s0,
    input logic        fe_first_s0,
    input logic        fe_dump_s0
);

  localparam int LATENCY = 4;

  // ---------------------------------------------------------------------------
  // Capture start tracking
  // ---------------------------------------------------------------------------
  logic        sva_first;
  logic        sva_tag_load_q;
  logic [47:0] sva_count_q;
  logic [47:0] sva_tag_q;

  wire         sva_accept = fe_valid && cap_fe_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_first      <= 1'b1;
      sva_tag_load_q <= 1'b0;
      sva_count_q    <= '0;
      sva_tag_q      <= '0;
    end else begin
      sva_first      <= !cap_fe_run || (sva_first && !sva_accept);
      sva_tag_load_q <= sva_accept && sva_first;
      sva_count_q    <= fe_count;
      sva_tag_q      <= fe_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Output stream
  // ---------------------------------------------------------------------------
  a_out_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_smp_valid || cap_fe_run);

  a_out_from_accepted_sample :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_smp_valid || $past(sva_accept, LATENCY));

  a_first_sample_no_dump :
  assert property (@(posedge clk) disable iff (!rst_n) !(fe_valid_s0 && fe_first_s0 && fe_dump_s0));

  // ---------------------------------------------------------------------------
  // Time tag
  // ---------------------------------------------------------------------------
  a_tag_latch_or_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_tag == (sva_tag_load_q ? sva_count_q : sva_tag_q));

endmodule

bind ga_fe ga_fe_sva u_ga_fe_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .fe_valid    (fe_valid),
    .fe_count    (fe_count),
    .cap_fe_run  (cap_fe_run),
    .fe_smp_valid(fe_smp_valid),
    .fe_tag      (fe_tag),
    .fe_valid_s0 (fe_valid_s0),
    .fe_first_s0 (fe_first_s0),
    .fe_dump_s0  (fe_dump_s0)
);
