// =============================================================================
// ga_trk_regs_config_sva.sv : sticky register, interrupt and load checks
// =============================================================================

module ga_trk_regs_config_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] pwdata,
    input logic        regs_write,
    input logic        regs_sel_period,
    input logic        regs_sel_irq_status,
    input logic        regs_sel_cmd_err,
    input logic        regs_sel_load,
    input logic        regs_push,
    input logic        regs_drop,
    input logic        regs_out_set,
    input logic        regs_state_change,
    input logic        regs_cmd_reject,
    input logic        loop_err_valid,
    input logic [ 1:0] loop_err_code,
    input logic        buf_ovr,
    input logic        corr_busy,
    input logic        loop_busy,
    input logic        irq,
    input logic        regs_period_bad_q,
    input logic [ 5:0] regs_irq_status_q,
    input logic [ 5:0] regs_irq_enable_q,
    input logic [ 3:0] regs_err_q,
    input logic [15:0] regs_block_max_q,
    input logic [ 7:0] regs_upd_max_q
);

  // ---------------------------------------------------------------------------
  // TIC_PERIOD check
  // ---------------------------------------------------------------------------
  // The flag is registered from the setup phase, so at the write it must
  // equal the check of the bus data.
  a_period_flag_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_write && regs_sel_period |-> regs_period_bad_q == (pwdata != 0 && pwdata < 32'd2048));

  // ---------------------------------------------------------------------------
  // Interrupt causes and command errors
  // ---------------------------------------------------------------------------
  // A W1C write that meets a cause keeps it.
  wire       sva_loop_err = loop_err_valid && loop_err_code != 2'd0;
  wire [5:0] sva_irq_event = {
    buf_ovr, regs_drop, regs_cmd_reject || sva_loop_err, regs_state_change, regs_out_set, regs_push
  };
  wire [3:0] sva_err_event = {
    loop_err_valid && loop_err_code == 2'd3,
    loop_err_valid && loop_err_code == 2'd2,
    loop_err_valid && loop_err_code == 2'd1,
    regs_cmd_reject
  };
  wire [5:0] sva_irq_clear = (regs_write && regs_sel_irq_status) ? pwdata[5:0] : 6'd0;
  wire [3:0] sva_err_clear = (regs_write && regs_sel_cmd_err) ? pwdata[3:0] : 4'd0;

  logic [5:0] sva_irq_expect;
  logic [3:0] sva_err_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_irq_expect <= '0;
      sva_err_expect <= '0;
    end else begin
      sva_irq_expect <= (regs_irq_status_q & ~sva_irq_clear) | sva_irq_event;
      sva_err_expect <= (regs_err_q & ~sva_err_clear) | sva_err_event;
    end
  end

  a_irq_w1c :
  assert property (@(posedge clk) disable iff (!rst_n) regs_irq_status_q == sva_irq_expect);

  a_err_w1c :
  assert property (@(posedge clk) disable iff (!rst_n) regs_err_q == sva_err_expect);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq == |(regs_irq_status_q & regs_irq_enable_q));

  // ---------------------------------------------------------------------------
  // Load register
  // ---------------------------------------------------------------------------
  // Runs are measured here from the busy inputs. A finished run must show in
  // LOAD unless a LOAD write meets the cycle after it, and LOAD never drops
  // except at a write.
  int unsigned        sva_block_run;
  int unsigned        sva_upd_run;
  logic        [ 7:0] sva_upd_last;
  logic        [15:0] sva_block_last;
  logic               sva_load_wr_last;
  logic               sva_block_end_last;
  logic               sva_upd_end_last;
  logic        [15:0] sva_block_len_last;
  logic        [ 7:0] sva_upd_len_last;

  wire                sva_load_wr = regs_write && regs_sel_load;
  wire                sva_block_end = !corr_busy && sva_block_run != 0 && !sva_load_wr;
  wire                sva_upd_end = !loop_busy && sva_upd_run != 0 && !sva_load_wr;
  wire         [15:0] sva_block_len = sva_block_run > 32'hFFFF ? 16'hFFFF : 16'(sva_block_run);
  wire         [ 7:0] sva_upd_len = sva_upd_run > 32'hFF ? 8'hFF : 8'(sva_upd_run);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_block_run    <= 0;
      sva_upd_run      <= 0;
      sva_load_wr_last <= 1'b0;
    end else begin
      sva_block_run    <= corr_busy ? sva_block_run + 1 : 0;
      sva_upd_run      <= loop_busy ? sva_upd_run + 1 : 0;
      sva_load_wr_last <= sva_load_wr;
    end
  end

  always_ff @(posedge clk) begin
    sva_block_last     <= regs_block_max_q;
    sva_upd_last       <= regs_upd_max_q;
    sva_block_end_last <= sva_block_end;
    sva_upd_end_last   <= sva_upd_end;
    sva_block_len_last <= sva_block_len;
    sva_upd_len_last   <= sva_upd_len;
  end

  a_load_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_load_wr |=> regs_block_max_q == 0 && regs_upd_max_q == 0);

  a_load_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sva_load_wr_last |-> regs_block_max_q >= sva_block_last && regs_upd_max_q >= sva_upd_last);

  a_load_block_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_block_end_last |-> regs_block_max_q >= sva_block_len_last);

  a_load_update_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_upd_end_last |-> regs_upd_max_q >= sva_upd_len_last);

  // Worst cases from the busy inputs alone, compared one cycle after they
  // are counted as the datasheet's LOAD write rule requires
  logic [15:0] sva_block_worst;
  logic [ 7:0] sva_upd_worst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_block_worst <= '0;
      sva_upd_worst   <= '0;
    end else if (sva_load_wr) begin
      sva_block_worst <= '0;
      sva_upd_worst   <= '0;
    end else begin
      if (sva_block_len > sva_block_worst) sva_block_worst <= sva_block_len;
      if (sva_upd_len > sva_upd_worst) sva_upd_worst <= sva_upd_len;
    end
  end

  a_load_block_exact :
  assert property (@(posedge clk) disable iff (!rst_n) regs_block_max_q == sva_block_worst);

  a_load_update_exact :
  assert property (@(posedge clk) disable iff (!rst_n) regs_upd_max_q == sva_upd_worst);

endmodule

bind ga_trk_regs ga_trk_regs_config_sva u_config_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .pwdata             (pwdata),
    .regs_write         (regs_write),
    .regs_sel_period    (regs_sel_period),
    .regs_sel_irq_status(regs_sel_irq_status),
    .regs_sel_cmd_err   (regs_sel_cmd_err),
    .regs_sel_load      (regs_sel_load),
    .regs_push          (regs_push),
    .regs_drop          (regs_drop),
    .regs_out_set       (regs_out_set),
    .regs_state_change  (regs_state_change),
    .regs_cmd_reject    (regs_cmd_reject),
    .loop_err_valid     (loop_err_valid),
    .loop_err_code      (loop_err_code),
    .buf_ovr            (buf_ovr),
    .corr_busy          (corr_busy),
    .loop_busy          (loop_busy),
    .irq                (irq),
    .regs_period_bad_q  (regs_period_bad_q),
    .regs_irq_status_q  (regs_irq_status_q),
    .regs_irq_enable_q  (regs_irq_enable_q),
    .regs_err_q         (regs_err_q),
    .regs_block_max_q   (regs_block_max_q),
    .regs_upd_max_q     (regs_upd_max_q)
);
