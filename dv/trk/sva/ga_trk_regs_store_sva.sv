// =============================================================================
// ga_trk_regs_store_sva.sv : read pipeline, FIFO and sequence lock checks
// =============================================================================

module ga_trk_regs_store_sva #(
    parameter int CHANNELS = 48
) (
    input logic                clk,
    input logic                rst_n,
    input logic                regs_enable,
    input logic                loop_out_valid,
    input logic                regs_out_ready,
    input logic [         1:0] loop_out_type,
    input logic [         5:0] loop_out_chan,
    input logic [         1:0] loop_out_row,
    input logic                regs_ram_read,
    input logic                regs_ram_done,
    input logic                regs_rd_s1,
    input logic                regs_rd_s2,
    input logic                regs_rd_s3,
    input logic                regs_push,
    input logic                regs_pop,
    input logic [         6:0] regs_fifo_count,
    input logic [        31:0] regs_seq_q,
    input logic                regs_set_open_q,
    input logic [CHANNELS-1:0] regs_written_q
);

  // ---------------------------------------------------------------------------
  // Read pipeline and port hold
  // ---------------------------------------------------------------------------
  a_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({regs_rd_s1, regs_rd_s2, regs_rd_s3}));

  a_read_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_rd_s1 |-> regs_ram_read);

  a_read_steps :
  assert property (@(posedge clk) disable iff (!rst_n) regs_rd_s1 |=> regs_rd_s2);

  a_read_steps_last :
  assert property (@(posedge clk) disable iff (!rst_n) regs_rd_s2 |=> regs_rd_s3);

  a_read_done :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ram_done == regs_rd_s3);

  a_out_hold_read :
  assert property (@(posedge clk) disable iff (!rst_n) regs_rd_s2 |-> !regs_out_ready);

  a_out_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_rd_s2 |-> regs_out_ready);

  // ---------------------------------------------------------------------------
  // Report FIFO
  // ---------------------------------------------------------------------------
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) regs_pop |-> regs_fifo_count != 0);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) regs_push |-> regs_fifo_count < 7'd64);

  a_pop_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) regs_pop |-> regs_rd_s3);

  // ---------------------------------------------------------------------------
  // Sequence lock and written vector
  // ---------------------------------------------------------------------------
  // Shadow sequence and written vector, from the loop handshake alone. A set
  // cut short by clearing CTRL.ENABLE is closed without a step.
  wire                sva_out_take = loop_out_valid && regs_out_ready;
  wire                sva_out_meas = sva_out_take && loop_out_type == 2'd1;
  wire                sva_out_set = sva_out_take && loop_out_type == 2'd2;

  logic        [31:0] sva_seq;
  logic               sva_open;
  logic [CHANNELS-1:0] sva_written;
  logic        [31:0] sva_seq_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_seq     <= '0;
      sva_open    <= 1'b0;
      sva_written <= '0;
    end else begin
      if (sva_out_meas) begin
        if (!sva_open) begin
          sva_seq     <= sva_seq + (sva_seq[0] ? 32'd2 : 32'd1);
          sva_written <= '0;
        end
        if (loop_out_row == 2'd3 && int'(loop_out_chan) < CHANNELS) begin
          if (!sva_open) sva_written <= CHANNELS'(1) << loop_out_chan;
          else sva_written[loop_out_chan] <= 1'b1;
        end
        sva_open <= regs_enable;
      end else if (sva_out_set) begin
        if (sva_open) begin
          sva_seq <= sva_seq + 32'd1;
        end else begin
          sva_seq     <= sva_seq + (sva_seq[0] ? 32'd1 : 32'd2);
          sva_written <= '0;
        end
        sva_open <= 1'b0;
      end else if (!regs_enable) begin
        sva_open <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) sva_seq_last <= regs_seq_q;

  a_seq_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) regs_seq_q == sva_seq);

  a_written_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) regs_written_q == sva_written);

  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_seq_q != sva_seq_last |-> regs_seq_q - sva_seq_last inside {32'd1, 32'd2});

  a_seq_open_odd :
  assert property (@(posedge clk) disable iff (!rst_n) regs_set_open_q |-> regs_seq_q[0]);

  a_seq_done_even :
  assert property (@(posedge clk) disable iff (!rst_n) sva_out_set |=> !regs_seq_q[0]);

endmodule

bind ga_trk_regs ga_trk_regs_store_sva #(
    .CHANNELS(CHANNELS)
) u_store_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_enable    (regs_enable),
    .loop_out_valid (loop_out_valid),
    .regs_out_ready (regs_out_ready),
    .loop_out_type  (loop_out_type),
    .loop_out_chan  (loop_out_chan),
    .loop_out_row   (loop_out_row),
    .regs_ram_read  (regs_ram_read),
    .regs_ram_done  (regs_ram_done),
    .regs_rd_s1     (regs_rd_s1),
    .regs_rd_s2     (regs_rd_s2),
    .regs_rd_s3     (regs_rd_s3),
    .regs_push      (regs_push),
    .regs_pop       (regs_pop),
    .regs_fifo_count(regs_fifo_count),
    .regs_seq_q     (regs_seq_q),
    .regs_set_open_q(regs_set_open_q),
    .regs_written_q (regs_written_q)
);
