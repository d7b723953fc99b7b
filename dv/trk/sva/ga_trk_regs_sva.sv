// =============================================================================
// ga_trk_regs_sva.sv : registers unit checks at its ports
// =============================================================================

module ga_trk_regs_sva #(
    parameter int CHANNELS = 48
) (
    input logic                clk,
    input logic                rst_n,
    input logic [        13:0] paddr,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [        31:0] pwdata,
    input logic [        31:0] prdata,
    input logic                pready,
    input logic                pslverr,
    input logic                irq,
    input logic                regs_enable,
    input logic [        31:0] regs_tic_period,
    input logic                regs_tic_arm,
    input logic                buf_halted,
    input logic                buf_ovr,
    input logic                regs_cmd_valid,
    input logic                loop_cmd_ready,
    input logic [         1:0] regs_cmd_op,
    input logic [         5:0] regs_cmd_chan,
    input logic [        47:0] regs_cmd_sample,
    input logic [        31:0] regs_cmd_carr,
    input logic [        31:0] regs_cmd_code,
    input logic [        31:0] regs_cmd_frac,
    input logic [         9:0] regs_cmd_g2,
    input logic [         2:0] regs_cmd_len,
    input logic [         4:0] regs_cmd_bp,
    input logic [         1:0] regs_cmd_pull,
    input logic [         1:0] regs_cmd_track,
    input logic                loop_err_valid,
    input logic [         1:0] loop_err_code,
    input logic [         5:0] loop_err_chan,
    input logic                regs_cf_req,
    input logic                regs_cf_we,
    input logic [         4:0] regs_cf_addr,
    input logic [        31:0] regs_cf_wdata,
    input logic                loop_cf_gnt,
    input logic                loop_out_valid,
    input logic                regs_out_ready,
    input logic [         1:0] loop_out_type,
    input logic [         5:0] loop_out_chan,
    input logic [         1:0] loop_out_row,
    input logic [        63:0] loop_out_data,
    input logic [         8:0] loop_st_data,
    input logic                regs_ram_en,
    input logic                regs_ram_we,
    input logic [         7:0] regs_ram_addr,
    input logic                regs_push,
    input logic                regs_drop,
    input logic [         6:0] regs_fifo_count,
    input logic                corr_busy,
    input logic                loop_busy
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  // Offsets and fields are written out here from the interface datasheet and
  // not taken from the shared include, so a slip there is caught too.
  // verilog_format: off
  localparam logic [13:0] R_ID          = 14'h000;
  localparam logic [13:0] R_CTRL        = 14'h004;
  localparam logic [13:0] R_STATUS      = 14'h008;
  localparam logic [13:0] R_TIC_HI      = 14'h014;
  localparam logic [13:0] R_TIC_PERIOD  = 14'h018;
  localparam logic [13:0] R_SEQ         = 14'h01C;
  localparam logic [13:0] R_IRQ_STATUS  = 14'h020;
  localparam logic [13:0] R_IRQ_ENABLE  = 14'h024;
  localparam logic [13:0] R_CMD_ERR     = 14'h028;
  localparam logic [13:0] R_DROP_COUNT  = 14'h02C;
  localparam logic [13:0] R_RPT_LO      = 14'h030;
  localparam logic [13:0] R_RPT_HI      = 14'h034;
  localparam logic [13:0] R_RPT_EN_LO   = 14'h038;
  localparam logic [13:0] R_RPT_EN_HI   = 14'h03C;
  localparam logic [13:0] R_WRITTEN_LO  = 14'h040;
  localparam logic [13:0] R_WRITTEN_HI  = 14'h044;
  localparam logic [13:0] R_LOAD        = 14'h048;
  localparam logic [13:0] R_SMP_LO      = 14'h080;
  localparam logic [13:0] R_SMP_HI      = 14'h084;
  localparam logic [13:0] R_CARR        = 14'h088;
  localparam logic [13:0] R_CODE        = 14'h08C;
  localparam logic [13:0] R_FRAC        = 14'h090;
  localparam logic [13:0] R_PARAM       = 14'h094;
  localparam logic [13:0] R_CMD         = 14'h098;
  localparam int          FULL_CHANNELS = 48;
  localparam int          FIFO_DEPTH    = 64;
  localparam int          MEAS_ROWS     = 4 * FULL_CHANNELS;
  localparam int          WAIT_MAX      = 6;
  // verilog_format: on

  function automatic logic sva_is_meas(logic [13:0] addr);
    return addr >= 14'h1000 && addr < 14'h1000 + 14'(32 * FULL_CHANNELS) && addr[1:0] == 2'b00;
  endfunction

  function automatic logic sva_is_coef(logic [13:0] addr);
    return addr >= 14'h100 && addr < 14'h180 && addr[1:0] == 2'b00;
  endfunction

  function automatic logic sva_mapped(logic [13:0] addr);
    logic in_regs, in_status;
    in_regs   = addr <= 14'h048 || (addr >= R_SMP_LO && addr <= R_CMD);
    in_status = addr >= 14'h200 && addr < 14'h200 + 14'(4 * FULL_CHANNELS);
    if (addr[1:0] != 2'b00) return 1'b0;
    return in_regs || in_status || sva_is_coef(addr) || sva_is_meas(addr);
  endfunction

  function automatic logic sva_may_wait(logic [13:0] addr);
    return addr == R_RPT_LO || addr == R_RPT_HI || sva_is_meas(addr);
  endfunction

  // A COEF access can wait for the loop engine
  localparam int CF_WAIT_MAX = 210;

  // ---------------------------------------------------------------------------
  // APB shadow state
  // ---------------------------------------------------------------------------
  // verilog_format: off
  logic        sva_started = 1'b0;
  logic        sva_live;
  int unsigned sva_stall;
  logic [31:0] sva_smp_lo;
  logic [15:0] sva_smp_hi;
  logic [31:0] sva_carr;
  logic [31:0] sva_code;
  logic [31:0] sva_frac;
  logic [31:0] sva_param;
  logic [47:0] sva_rpt_en;
  logic        sva_enable;
  logic [31:0] sva_period;
  logic [ 5:0] sva_irq_en;

  wire sva_access    = psel && penable;
  wire sva_done      = sva_access && pready;
  wire sva_wr        = sva_done && pwrite;
  wire sva_rd        = sva_done && !pwrite;
  wire sva_mapped_a  = sva_mapped(paddr);
  wire sva_may_wait_a = sva_may_wait(paddr);
  wire sva_meas_a    = sva_is_meas(paddr);
  wire sva_status_a  = paddr >= 14'h200 && paddr < 14'h200 + 14'(4 * CHANNELS) &&
                       paddr[1:0] == 2'b00;

  wire [ 1:0] sva_op      = pwdata[1:0];
  wire [ 5:0] sva_chan    = pwdata[13:8];
  wire [ 2:0] sva_len     = sva_param[14:12];
  wire [ 4:0] sva_bp      = sva_param[20:16];
  wire [ 4:0] sva_spacing = pwdata[20:16];

  wire sva_cmd_bad    = regs_cmd_valid || !sva_enable || buf_halted || sva_op == 2'd0 ||
                        int'(sva_chan) >= CHANNELS || sva_len > 3'd5 || sva_bp > 5'd19 ||
                        (sva_op == 2'd1 && (sva_code < 32'h0F00_0000 ||
                                            sva_code > 32'h1100_0000 || sva_frac >= sva_code));
  wire sva_coef_bad   = sva_is_coef(paddr) && paddr[4:2] == 3'd3 &&
                        (sva_spacing < 5'd2 || sva_spacing > 5'd16);
  wire sva_period_bad = paddr == R_TIC_PERIOD && pwdata != 0 && pwdata < 32'd2048;
  wire sva_wr_bad     = (paddr == R_CMD && sva_cmd_bad) || sva_coef_bad || sva_period_bad;
  wire sva_cmd_write  = sva_wr && paddr == R_CMD;
  wire sva_cmd_issue  = sva_cmd_write && !sva_cmd_bad;
  // verilog_format: on

  always_ff @(posedge clk) sva_started <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_live   <= 1'b0;
      sva_stall  <= 0;
      sva_smp_lo <= '0;
      sva_smp_hi <= '0;
      sva_carr   <= '0;
      sva_code   <= 32'h1000_0000;
      sva_frac   <= '0;
      sva_param  <= '0;
      sva_rpt_en <= '1;
      sva_enable <= 1'b0;
      sva_period <= '0;
      sva_irq_en <= '0;
    end else begin
      sva_live  <= 1'b1;
      sva_stall <= (sva_access && !pready) ? sva_stall + 1 : 0;
      if (sva_wr) begin
        case (paddr)
          R_SMP_LO: sva_smp_lo <= pwdata;
          R_SMP_HI: sva_smp_hi <= pwdata[15:0];
          R_CARR: sva_carr <= pwdata;
          R_CODE: sva_code <= pwdata;
          R_FRAC: sva_frac <= pwdata;
          R_PARAM: sva_param <= pwdata;
          R_RPT_EN_LO: sva_rpt_en[31:0] <= pwdata;
          R_RPT_EN_HI: sva_rpt_en[47:32] <= pwdata[15:0];
          R_CTRL: sva_enable <= pwdata[0];
          R_TIC_PERIOD: if (!sva_period_bad) sva_period <= pwdata;
          R_IRQ_ENABLE: sva_irq_en <= pwdata[5:0];
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Values of the previous cycle
  // ---------------------------------------------------------------------------
  // Kept in flops, so the properties below need no sampled-value functions.
  logic          sva_coef_bad_last;
  logic          sva_cf_req_last;
  logic          sva_cf_held_last;
  logic [  37:0] sva_cf_last;
  logic          sva_tic_hi_last;
  logic          sva_out_stall_last;
  logic [  73:0] sva_out_last;

  wire  [  73:0] sva_out_fields = {loop_out_type, loop_out_chan, loop_out_row, loop_out_data};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_coef_bad_last  <= 1'b0;
      sva_tic_hi_last    <= 1'b0;
      sva_out_stall_last <= 1'b0;
    end else begin
      sva_coef_bad_last  <= sva_wr && sva_coef_bad;
      sva_tic_hi_last    <= sva_wr && paddr == R_TIC_HI && sva_enable;
      sva_out_stall_last <= loop_out_valid && !regs_out_ready && regs_enable;
    end
  end

  always_ff @(posedge clk) begin
    sva_cf_req_last  <= regs_cf_req;
    sva_cf_held_last <= regs_cf_req && !loop_cf_gnt;
    sva_cf_last      <= {regs_cf_we, regs_cf_addr, regs_cf_wdata};
    sva_out_last     <= sva_out_fields;
  end

  // ---------------------------------------------------------------------------
  // APB protocol and errors
  // ---------------------------------------------------------------------------
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> sva_access);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // The access phase that meets the first cycle after release is excluded,
  // because its setup phase fell in reset.
  a_wait_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_access && !pready && sva_live |-> (!pwrite && sva_may_wait_a) || sva_is_coef(paddr));

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_access && !sva_is_coef(paddr) |-> sva_stall <= WAIT_MAX);

  a_coef_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sva_stall <= CF_WAIT_MAX);

  a_unmapped_error :
  assert property (@(posedge clk) disable iff (!rst_n) sva_done && !sva_mapped_a |-> pslverr);

  a_unmapped_zero :
  assert property (@(posedge clk) disable iff (!rst_n) sva_rd && !sva_mapped_a |-> prdata == 0);

  a_read_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) sva_rd && sva_mapped_a |-> !pslverr);

  a_write_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_wr && sva_mapped_a |-> pslverr == sva_wr_bad);

  a_id_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && paddr == R_ID |-> prdata == 32'h4754_0104);

  a_period_kept :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tic_period == sva_period);

  a_enable_follows :
  assert property (@(posedge clk) disable iff (!rst_n) regs_enable == sva_enable);

  a_tic_arm :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tic_arm == sva_tic_hi_last);

  a_coef_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_coef_bad_last |-> !(regs_cf_req && regs_cf_we && !sva_cf_req_last));

  a_coef_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_cf_held_last |-> regs_cf_req && {regs_cf_we, regs_cf_addr, regs_cf_wdata} == sva_cf_last);

  a_coef_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) loop_cf_gnt |-> regs_cf_req);

  // Through reset, so these two carry no disable clause
  a_ready_in_reset :
  assert property (@(posedge clk) !sva_started || rst_n || !pready);

  a_irq_in_reset :
  assert property (@(posedge clk) !sva_started || rst_n || !irq);

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  // Command fields as one vector, as staged by software and as offered
  wire [173:0] sva_cmd_staged = {
    sva_op,
    sva_chan,
    sva_smp_hi,
    sva_smp_lo,
    sva_carr,
    sva_code,
    sva_frac,
    sva_param[9:0],
    sva_len,
    sva_bp,
    sva_param[25:24],
    sva_param[29:28]
  };
  wire [173:0] sva_cmd_offered = {
    regs_cmd_op,
    regs_cmd_chan,
    regs_cmd_sample,
    regs_cmd_carr,
    regs_cmd_code,
    regs_cmd_frac,
    regs_cmd_g2,
    regs_cmd_len,
    regs_cmd_bp,
    regs_cmd_pull,
    regs_cmd_track
  };

  logic [173:0] sva_cmd_issued;
  logic sva_cmd_new;
  logic sva_cmd_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_cmd_issued  <= '0;
      sva_cmd_new     <= 1'b0;
      sva_cmd_pending <= 1'b0;
    end else begin
      sva_cmd_new <= sva_cmd_issue;
      if (sva_cmd_issue) sva_cmd_issued <= sva_cmd_staged;
      if (sva_cmd_issue) sva_cmd_pending <= 1'b1;
      else if ((regs_cmd_valid && loop_cmd_ready) || (sva_wr && paddr == R_CTRL && !pwdata[0]))
        sva_cmd_pending <= 1'b0;
    end
  end

  a_cmd_valid :
  assert property (@(posedge clk) disable iff (!rst_n) regs_cmd_valid == sva_cmd_pending);

  a_cmd_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_cmd_valid |-> sva_cmd_offered == sva_cmd_issued);

  a_cmd_reject :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_cmd_write && sva_cmd_bad |=> !sva_cmd_new && (irq || !sva_irq_en[3]));

  a_cmd_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_enable |-> !regs_cmd_valid);

  a_status_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && paddr == R_STATUS |-> prdata == {
        17'd0, regs_fifo_count, 5'd0, regs_cmd_valid, buf_halted, regs_enable
      });

  // ---------------------------------------------------------------------------
  // Report FIFO
  // ---------------------------------------------------------------------------
  // Reports are kept in a shadow queue filled from the loop handshake and the
  // enables software wrote, and every RPT_LO and RPT_HI read is compared
  // with its head.
  // verilog_format: off
  logic [63:0] sva_fifo [FIFO_DEPTH];
  int unsigned sva_fifo_wr;
  int unsigned sva_fifo_rd;
  int unsigned sva_count;
  int unsigned sva_kept;
  int unsigned sva_pushed;
  int unsigned sva_dropped;
  int unsigned sva_drop_count;

  wire        sva_out_take = loop_out_valid && regs_out_ready;
  wire        sva_out_rpt  = sva_out_take && loop_out_type == 2'd0;
  wire        sva_out_meas = sva_out_take && loop_out_type == 2'd1;
  wire        sva_out_set  = sva_out_take && loop_out_type == 2'd2;
  wire [ 5:0] sva_rpt_chan = loop_out_data[63:58];
  wire        sva_change   = loop_out_data[51];
  wire        sva_keep     = sva_out_rpt && (sva_change ||
                             (int'(sva_rpt_chan) < CHANNELS && sva_rpt_en[sva_rpt_chan]));
  wire        sva_full     = sva_count == FIFO_DEPTH;
  wire        sva_push     = sva_keep && !sva_full;
  wire        sva_pop      = sva_rd && paddr == R_RPT_HI && sva_count != 0;
  wire [63:0] sva_head     = sva_fifo[sva_fifo_rd];
  // verilog_format: on

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_fifo_wr    <= 0;
      sva_fifo_rd    <= 0;
      sva_count      <= 0;
      sva_kept       <= 0;
      sva_pushed     <= 0;
      sva_dropped    <= 0;
      sva_drop_count <= 0;
    end else begin
      if (sva_push) begin
        sva_fifo[sva_fifo_wr] <= loop_out_data;
        sva_fifo_wr <= (sva_fifo_wr + 1) % FIFO_DEPTH;
      end
      if (sva_pop) sva_fifo_rd <= (sva_fifo_rd + 1) % FIFO_DEPTH;
      sva_count   <= sva_count + int'(sva_push) - int'(sva_pop);
      sva_kept    <= sva_kept + int'(sva_keep);
      sva_pushed  <= sva_pushed + int'(regs_push);
      sva_dropped <= sva_dropped + int'(regs_drop);
      if (sva_wr && paddr == R_DROP_COUNT) sva_drop_count <= int'(sva_keep && sva_full);
      else if (sva_keep && sva_full && sva_drop_count < 32'hFFFF)
        sva_drop_count <= sva_drop_count + 1;
    end
  end

  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(regs_fifo_count) == sva_count);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(regs_fifo_count) <= FIFO_DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_push |-> int'(regs_fifo_count) < FIFO_DEPTH);

  a_push_match :
  assert property (@(posedge clk) disable iff (!rst_n) regs_push == sva_push);

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) regs_drop |-> sva_full && sva_keep);

  // Every report that passes the enables is either pushed or counted
  a_no_report_lost :
  assert property (@(posedge clk) disable iff (!rst_n) sva_kept == sva_pushed + sva_dropped);

  a_report_lo :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && paddr == R_RPT_LO |-> prdata == (sva_count == 0 ? 32'd0 : sva_head[31:0]));

  a_report_hi :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && paddr == R_RPT_HI |-> prdata == (sva_count == 0 ? 32'd0 : sva_head[63:32]));

  a_drop_count_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && paddr == R_DROP_COUNT |-> int'(prdata) == sva_drop_count);

  a_rpt_en_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && (paddr == R_RPT_EN_LO || paddr == R_RPT_EN_HI) && CHANNELS == FULL_CHANNELS |->
      prdata == (paddr == R_RPT_EN_LO ? sva_rpt_en[31:0] : {16'd0, sva_rpt_en[47:32]}));

  // ---------------------------------------------------------------------------
  // Interrupt causes and command errors
  // ---------------------------------------------------------------------------
  // Causes from the shadow state, so a W1C write that meets a cause keeps it
  wire [5:0] sva_irq_event = {
    buf_ovr,
    sva_keep && sva_full,
    (sva_cmd_write && sva_cmd_bad) || (loop_err_valid && loop_err_code != 2'd0),
    sva_out_rpt && sva_change,
    sva_out_set,
    sva_push
  };
  wire [3:0] sva_err_event = {
    loop_err_valid && loop_err_code == 2'd3,
    loop_err_valid && loop_err_code == 2'd2,
    loop_err_valid && loop_err_code == 2'd1,
    sva_cmd_write && sva_cmd_bad
  };
  wire [5:0] sva_irq_clear = (sva_wr && paddr == R_IRQ_STATUS) ? pwdata[5:0] : 6'd0;
  wire [3:0] sva_err_clear = (sva_wr && paddr == R_CMD_ERR) ? pwdata[3:0] : 4'd0;

  // Sticky registers kept from the causes alone
  logic [5:0] sva_irq_st;
  logic [3:0] sva_err;
  logic [5:0] sva_err_chan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_irq_st   <= '0;
      sva_err      <= '0;
      sva_err_chan <= '0;
    end else begin
      sva_irq_st <= (sva_irq_st & ~sva_irq_clear) | sva_irq_event;
      sva_err    <= (sva_err & ~sva_err_clear) | sva_err_event;
      if (loop_err_valid && loop_err_code != 2'd0) sva_err_chan <= loop_err_chan;
      else if (sva_cmd_write && sva_cmd_bad) sva_err_chan <= sva_chan;
    end
  end

  a_irq_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && paddr == R_IRQ_STATUS |-> prdata == {26'd0, sva_irq_st});

  a_irq_enable_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && paddr == R_IRQ_ENABLE |-> prdata == {26'd0, sva_irq_en});

  a_err_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && paddr == R_CMD_ERR |-> prdata == {18'd0, sva_err_chan, 4'd0, sva_err});

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(sva_irq_st & sva_irq_en));

  a_chan_status_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && sva_status_a |-> prdata == {23'd0, loop_st_data});

  // ---------------------------------------------------------------------------
  // Loop output handshake
  // ---------------------------------------------------------------------------
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_out_stall_last |-> loop_out_valid && sva_out_fields == sva_out_last);

  // ---------------------------------------------------------------------------
  // Sequence lock and written vector
  // ---------------------------------------------------------------------------
  // Shadow sequence and written vector, from the loop handshake alone. A set
  // cut short by clearing CTRL.ENABLE is closed without a step.
  logic [        31:0] sva_seq;
  logic                sva_open;
  logic [CHANNELS-1:0] sva_written;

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

  a_seq_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && paddr == R_SEQ |-> prdata == sva_seq);

  a_written_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && (paddr == R_WRITTEN_LO || paddr == R_WRITTEN_HI) |->
      prdata == 32'(paddr == R_WRITTEN_LO ? 64'(sva_written) : 64'(sva_written) >> 32));

  // ---------------------------------------------------------------------------
  // Measurement rows
  // ---------------------------------------------------------------------------
  // A shadow of the rows checks every MEAS read of a written channel, and
  // the state rule for a channel that is not written.
  logic [63:0] sva_rows[MEAS_ROWS];

  always_ff @(posedge clk) begin
    if (rst_n && sva_out_meas) sva_rows[4*int'(loop_out_chan)+int'(loop_out_row)] <= loop_out_data;
  end

  // verilog_format: off
  wire [ 5:0] sva_meas_chan    = paddr[10:5];
  wire [ 2:0] sva_meas_word    = paddr[4:2];
  wire [63:0] sva_meas_row     = sva_rows[4*int'(sva_meas_chan)+int'(sva_meas_word[2:1])];
  wire [31:0] sva_meas_data    = sva_meas_word[0] ? sva_meas_row[63:32] : sva_meas_row[31:0];
  wire        sva_meas_written = int'(sva_meas_chan) < CHANNELS && sva_written[sva_meas_chan];
  wire [31:0] sva_meas_blank   = (sva_meas_word == 3'd1 && int'(sva_meas_chan) < CHANNELS) ?
                                 {13'd0, loop_st_data[2:0], 16'd0} : 32'd0;
  // verilog_format: on

  a_meas_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && sva_meas_a && sva_meas_written |-> prdata == sva_meas_data);

  a_meas_blank :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && sva_meas_a && !sva_meas_written |-> prdata == sva_meas_blank);

  // ---------------------------------------------------------------------------
  // Load register
  // ---------------------------------------------------------------------------
  // Worst cases from the busy inputs alone, compared one cycle after they
  // are counted as the datasheet's LOAD write rule requires
  int unsigned        sva_block_run;
  int unsigned        sva_upd_run;
  logic        [15:0] sva_block_worst;
  logic        [ 7:0] sva_upd_worst;

  wire                sva_load_wr = sva_wr && paddr == R_LOAD;
  wire         [15:0] sva_block_len = sva_block_run > 32'hFFFF ? 16'hFFFF : 16'(sva_block_run);
  wire         [ 7:0] sva_upd_len = sva_upd_run > 32'hFF ? 8'hFF : 8'(sva_upd_run);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_block_run   <= 0;
      sva_upd_run     <= 0;
      sva_block_worst <= '0;
      sva_upd_worst   <= '0;
    end else begin
      sva_block_run <= corr_busy ? sva_block_run + 1 : 0;
      sva_upd_run   <= loop_busy ? sva_upd_run + 1 : 0;
      if (sva_load_wr) begin
        sva_block_worst <= '0;
        sva_upd_worst   <= '0;
      end else begin
        if (sva_block_len > sva_block_worst) sva_block_worst <= sva_block_len;
        if (sva_upd_len > sva_upd_worst) sva_upd_worst <= sva_upd_len;
      end
    end
  end

  a_load_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rd && paddr == R_LOAD |-> prdata == {8'd0, sva_upd_worst, sva_block_worst});

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  // The loop output is held exactly in the cycle that an APB read owns the
  // port, which ga_trk_regs_store_sva checks.
  wire sva_port_rd = !regs_out_ready;
  wire sva_port_users_ok = $onehot0({sva_port_rd, regs_push, sva_out_meas});

  a_port_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) sva_port_users_ok);

  a_port_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ram_we == (regs_push || sva_out_meas) && (!regs_ram_we || regs_ram_en));

  a_port_read :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ram_en && !regs_ram_we |-> sva_port_rd);

  // A read owns the port with the row of the FIFO head or of the
  // measurement word.
  a_read_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_port_rd |-> int'(regs_ram_addr) == (sva_meas_a ?
          64 + 4 * int'(sva_meas_chan) + int'(sva_meas_word[2:1]) : int'(sva_fifo_rd)));

  a_port_read_made :
  assert property (@(posedge clk) disable iff (!rst_n) sva_port_rd |-> regs_ram_en && !regs_ram_we);

  a_report_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_push |-> int'(regs_ram_addr) == sva_fifo_wr);

  a_meas_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_out_meas |-> int'(regs_ram_addr) == 64 + 4 * int'(loop_out_chan) + int'(loop_out_row));

endmodule

bind ga_trk_regs ga_trk_regs_sva #(
    .CHANNELS(CHANNELS)
) u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .paddr            (paddr),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .pwdata           (pwdata),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .irq              (irq),
    .regs_enable      (regs_enable),
    .regs_tic_period  (regs_tic_period),
    .regs_tic_arm     (regs_tic_arm),
    .buf_halted       (buf_halted),
    .buf_ovr          (buf_ovr),
    .regs_cmd_valid   (regs_cmd_valid),
    .loop_cmd_ready   (loop_cmd_ready),
    .regs_cmd_op      (regs_cmd_op),
    .regs_cmd_chan    (regs_cmd_chan),
    .regs_cmd_sample  (regs_cmd_sample),
    .regs_cmd_carr    (regs_cmd_carr),
    .regs_cmd_code    (regs_cmd_code),
    .regs_cmd_frac    (regs_cmd_frac),
    .regs_cmd_g2      (regs_cmd_g2),
    .regs_cmd_len     (regs_cmd_len),
    .regs_cmd_bp      (regs_cmd_bp),
    .regs_cmd_pull    (regs_cmd_pull),
    .regs_cmd_track   (regs_cmd_track),
    .loop_err_valid   (loop_err_valid),
    .loop_err_code    (loop_err_code),
    .loop_err_chan    (loop_err_chan),
    .regs_cf_req      (regs_cf_req),
    .regs_cf_we       (regs_cf_we),
    .regs_cf_addr     (regs_cf_addr),
    .regs_cf_wdata    (regs_cf_wdata),
    .loop_cf_gnt      (loop_cf_gnt),
    .loop_out_valid   (loop_out_valid),
    .regs_out_ready   (regs_out_ready),
    .loop_out_type    (loop_out_type),
    .loop_out_chan    (loop_out_chan),
    .loop_out_row     (loop_out_row),
    .loop_out_data    (loop_out_data),
    .loop_st_data     (loop_st_data),
    .regs_ram_en      (regs_ram_en),
    .regs_ram_we      (regs_ram_we),
    .regs_ram_addr    (regs_ram_addr),
    .regs_push        (regs_push),
    .regs_drop        (regs_drop),
    .regs_fifo_count  (regs_fifo_count),
    .corr_busy        (corr_busy),
    .loop_busy        (loop_busy)
);
