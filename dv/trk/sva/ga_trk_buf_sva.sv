// =============================================================================
// ga_trk_buf_sva.sv : block buffer packing, handover and overrun checks
// =============================================================================

module ga_trk_buf_sva #(
    parameter int BLOCK_WORDS = 128
) (
    input logic        clk,
    input logic        rst_n,
    input logic        regs_enable,
    input logic        fe_valid,
    input logic [ 1:0] fe_i,
    input logic [ 1:0] fe_q,
    input logic [47:0] fe_count,
    input logic        corr_busy,
    input logic        corr_rd_req,
    input logic [ 7:0] corr_rd_addr,
    input logic        buf_rd_gnt,
    input logic        buf_blk_valid,
    input logic        buf_blk_half,
    input logic [47:0] buf_blk_start,
    input logic        buf_ovr,
    input logic        buf_halted,
    input logic        buf_ram_en,
    input logic        buf_ram_we,
    input logic [ 7:0] buf_ram_addr,
    input logic [63:0] buf_ram_wdata
);

  localparam int LANES = 16;
  localparam int HALF_WORDS = 128;

  // ---------------------------------------------------------------------------
  // Shadow packer
  // ---------------------------------------------------------------------------
  // Samples are counted from the ports alone. A word is due one cycle after
  // its 16th sample, with the address of its block parity and word index.
  // verilog_format: off
  logic [63:0] sva_word;
  logic [63:0] sva_due_word;
  logic [ 7:0] sva_due_addr;
  logic        sva_due;
  logic        sva_due_last;
  int unsigned sva_lane;
  int unsigned sva_index;
  logic        sva_half;
  logic [47:0] sva_start;
  logic [47:0] sva_due_start;
  logic        sva_read_half;
  logic        sva_handed;
  logic        sva_halted_last;
  logic        sva_ovr_last;

  wire         sva_take   = fe_valid && regs_enable && !buf_halted;
  wire  [ 3:0] sva_sample = {fe_i, fe_q};
  wire  [63:0] sva_full   = sva_word | (64'(sva_sample) << (4 * sva_lane));
  // verilog_format: on

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_word        <= '0;
      sva_due_word    <= '0;
      sva_due_addr    <= '0;
      sva_due         <= 1'b0;
      sva_due_last    <= 1'b0;
      sva_lane        <= 0;
      sva_index       <= 0;
      sva_half        <= 1'b0;
      sva_start       <= '0;
      sva_due_start   <= '0;
      sva_read_half   <= 1'b0;
      sva_handed      <= 1'b0;
      sva_halted_last <= 1'b0;
      sva_ovr_last    <= 1'b0;
    end else begin
      sva_due      <= 1'b0;
      sva_due_last <= 1'b0;
      if (!regs_enable) begin
        sva_word  <= '0;
        sva_lane  <= 0;
        sva_index <= 0;
        sva_half  <= 1'b0;
      end else if (sva_take) begin
        if (sva_lane == 0 && sva_index == 0) sva_start <= fe_count;
        if (sva_lane == LANES - 1) begin
          sva_due      <= 1'b1;
          sva_due_word <= sva_full;
          sva_due_addr <= 8'(HALF_WORDS * int'(sva_half) + int'(sva_index));
          sva_word     <= '0;
          sva_lane     <= 0;
          if (sva_index == BLOCK_WORDS - 1) begin
            sva_due_last  <= 1'b1;
            sva_due_start <= sva_start;
            sva_index     <= 0;
            sva_half      <= !sva_half;
          end else begin
            sva_index <= sva_index + 1;
          end
        end else begin
          sva_word <= sva_full;
          sva_lane <= sva_lane + 1;
        end
      end
      sva_halted_last <= buf_halted;
      sva_ovr_last    <= buf_ovr;
      if (buf_blk_valid) begin
        sva_read_half <= buf_blk_half;
        sva_handed    <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word writes
  // ---------------------------------------------------------------------------
  a_write_due :
  assert property (@(posedge clk) disable iff (!rst_n) buf_ram_we == sva_due);

  a_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) buf_ram_we |-> buf_ram_en);

  a_write_word :
  assert property (@(posedge clk) disable iff (!rst_n) buf_ram_we |-> buf_ram_wdata == sva_due_word);

  a_write_addr :
  assert property (@(posedge clk) disable iff (!rst_n) buf_ram_we |-> buf_ram_addr == sva_due_addr);

  a_write_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_ram_we |-> int'(buf_ram_addr[6:0]) < BLOCK_WORDS);

  // ---------------------------------------------------------------------------
  // Handover and overrun
  // ---------------------------------------------------------------------------
  a_block_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buf_blk_valid || buf_ovr) == (sva_due_last && regs_enable));

  a_handover_idle :
  assert property (@(posedge clk) disable iff (!rst_n) buf_blk_valid |-> !corr_busy);

  a_overrun_busy :
  assert property (@(posedge clk) disable iff (!rst_n) buf_ovr |-> corr_busy);

  a_handover_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_blk_valid |-> buf_blk_half == sva_due_addr[7]);

  a_handover_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_blk_valid |-> buf_blk_start == sva_due_start);

  a_handover_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) buf_blk_valid |=> !buf_blk_valid);

  a_overrun_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) buf_ovr |=> !buf_ovr);

  a_overrun_halts :
  assert property (@(posedge clk) disable iff (!rst_n) buf_ovr |=> buf_halted);

  a_halt_cause :
  assert property (@(posedge clk) disable iff (!rst_n) buf_halted && !sva_halted_last |-> sva_ovr_last);

  a_halt_held :
  assert property (@(posedge clk) disable iff (!rst_n) buf_halted && regs_enable |=> buf_halted);

  a_halt_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_enable |=> !buf_halted);

  a_halt_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) buf_halted && sva_halted_last |-> !buf_ram_we);

  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_enable |-> !buf_blk_valid && !buf_ovr);

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  a_write_takes_port :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rd_gnt == !buf_ram_we);

  a_read_made :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_rd_req && buf_rd_gnt |-> buf_ram_en && !buf_ram_we && buf_ram_addr == corr_rd_addr);

  a_no_idle_enable :
  assert property (@(posedge clk) disable iff (!rst_n) buf_ram_en |-> buf_ram_we || corr_rd_req);

  // The half handed over last is never written while the correlator reads it
  a_read_half_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_busy && sva_handed && buf_ram_we |-> buf_ram_addr[7] != sva_read_half);

endmodule

bind ga_trk_buf ga_trk_buf_sva #(
    .BLOCK_WORDS(BLOCK_WORDS)
) u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs_enable  (regs_enable),
    .fe_valid     (fe_valid),
    .fe_i         (fe_i),
    .fe_q         (fe_q),
    .fe_count     (fe_count),
    .corr_busy    (corr_busy),
    .corr_rd_req  (corr_rd_req),
    .corr_rd_addr (corr_rd_addr),
    .buf_rd_gnt   (buf_rd_gnt),
    .buf_blk_valid(buf_blk_valid),
    .buf_blk_half (buf_blk_half),
    .buf_blk_start(buf_blk_start),
    .buf_ovr      (buf_ovr),
    .buf_halted   (buf_halted),
    .buf_ram_en   (buf_ram_en),
    .buf_ram_we   (buf_ram_we),
    .buf_ram_addr (buf_ram_addr),
    .buf_ram_wdata(buf_ram_wdata)
);
