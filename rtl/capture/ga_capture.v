// =============================================================================
// ga_capture.v : capture memory, replay and wipe-off
// =============================================================================

module ga_capture (
    input  wire        clk,
    input  wire        rst_n,
    // capture control
    input  wire        seq_cap_start,
    input  wire [ 3:0] seq_cap_len,
    input  wire        seq_abort,
    output wire        cap_done,
    output wire        cap_valid,
    output wire [ 3:0] cap_len,
    output wire        cap_busy,
    // front end
    output wire        cap_fe_run,
    input  wire        fe_smp_valid,
    input  wire [ 3:0] fe_smp,
    // replay parameters
    input  wire [ 2:0] seq_cell_ms,
    input  wire [31:0] seq_cell_freq,
    // replay stream
    input  wire        fft_rep_start,
    output wire        cap_rep_valid,
    output wire [15:0] cap_rep_a_re,
    output wire [15:0] cap_rep_a_im,
    output wire [15:0] cap_rep_b_re,
    output wire [15:0] cap_rep_b_im
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer          CAP_DW    = 16;
  localparam integer          SLOT_W    = 2;                    // four samples per word
  localparam integer          PACK_W    = CAP_DW - GA_SMP_W;    // first three samples
  localparam integer          WORD_MS_W = GA_CAP_AW - GA_MS_W;  // words of one ms

  localparam [GA_WORD_AW-1:0] REP_LAST  = {GA_WORD_AW{1'b1}};
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Capture control
  // ---------------------------------------------------------------------------
  reg cap_busy_q;
  reg cap_fe_run_q;
  reg cap_valid_q;
  reg cap_done_q;
  reg [GA_LEN_W-1:0] cap_len_q;
  reg [GA_LEN_W-1:0] cap_end_ms_q;
  reg [SLOT_W-1:0] cap_slot_q;
  reg [GA_CAP_AW-1:0] cap_word_q;
  reg [PACK_W-1:0] cap_pack_q;

  wire cap_take = fe_smp_valid & cap_fe_run_q;
  wire cap_wr_go = cap_take & (&cap_slot_q);
  wire                 cap_last = cap_wr_go
      & ({1'b0, cap_word_q[GA_CAP_AW-1-:GA_MS_W]} == cap_end_ms_q)
      & (&cap_word_q[WORD_MS_W-1:0]);

  // cap_fe_run rises one cycle after cap_busy, so that a capture restarted
  // while running still gives ga_fe a low cycle to restart on.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_busy_q   <= 1'b0;
      cap_fe_run_q <= 1'b0;
      cap_valid_q  <= 1'b0;
      cap_done_q   <= 1'b0;
      cap_len_q    <= {GA_LEN_W{1'b0}};
      cap_end_ms_q <= {GA_LEN_W{1'b0}};
      cap_slot_q   <= {SLOT_W{1'b0}};
      cap_word_q   <= {GA_CAP_AW{1'b0}};
    end else begin
      cap_done_q <= 1'b0;

      if (seq_abort) begin
        cap_busy_q   <= 1'b0;
        cap_fe_run_q <= 1'b0;
      end else if (seq_cap_start) begin
        cap_busy_q   <= 1'b1;
        cap_fe_run_q <= 1'b0;
        cap_valid_q  <= 1'b0;
        cap_len_q    <= {GA_LEN_W{1'b0}};
        cap_end_ms_q <= seq_cap_len - 1'b1;
        cap_slot_q   <= {SLOT_W{1'b0}};
        cap_word_q   <= {GA_CAP_AW{1'b0}};
      end else if (cap_last) begin
        cap_busy_q   <= 1'b0;
        cap_fe_run_q <= 1'b0;
        cap_valid_q  <= 1'b1;
        cap_done_q   <= 1'b1;
        cap_len_q    <= cap_end_ms_q + 1'b1;
      end else begin
        cap_fe_run_q <= cap_busy_q;
        if (cap_take) begin
          cap_slot_q <= cap_slot_q + 1'b1;
          if (cap_wr_go) begin
            cap_word_q <= cap_word_q + 1'b1;
          end
        end
      end
    end
  end

  // Sample packing, sample s at bits 4*(s mod 4) + 3 .. 4*(s mod 4)
  always @(posedge clk) begin
    if (cap_take) begin
      cap_pack_q <= {fe_smp, cap_pack_q[PACK_W-1:GA_SMP_W]};
    end
  end

  // ---------------------------------------------------------------------------
  // Replay control
  // ---------------------------------------------------------------------------
  // Cycle c of a replay reads word pair c / 4 of the millisecond, the word
  // of x_n on c mod 4 = 0 and the word of x_n+1024 on c mod 4 = 1. A start
  // is taken only for a millisecond inside the valid capture.
  reg rep_run_q;
  reg [GA_WORD_AW-1:0] rep_cnt_q;
  reg [GA_MS_W-1:0] rep_ms_q;

  wire rep_stop = seq_abort | seq_cap_start;
  wire                  rep_accept = fft_rep_start & ~rep_run_q & ~rep_stop & cap_valid_q
      & ({1'b0, seq_cell_ms} < cap_len_q);

  wire rep_rd_go = rep_run_q & ~rep_cnt_q[1];
  wire rep_rd_b = rep_cnt_q[0];
  wire [GA_CAP_AW-1:0] rep_rd_addr = {rep_ms_q, rep_rd_b, rep_cnt_q[GA_WORD_AW-1:SLOT_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_run_q <= 1'b0;
      rep_cnt_q <= {GA_WORD_AW{1'b0}};
      rep_ms_q  <= {GA_MS_W{1'b0}};
    end else if (rep_stop) begin
      rep_run_q <= 1'b0;
    end else if (rep_accept) begin
      rep_run_q <= 1'b1;
      rep_cnt_q <= {GA_WORD_AW{1'b0}};
      rep_ms_q  <= seq_cell_ms;
    end else if (rep_run_q) begin
      rep_cnt_q <= rep_cnt_q + 1'b1;
      if (rep_cnt_q == REP_LAST) begin
        rep_run_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capture RAM
  // ---------------------------------------------------------------------------
  // Every macro input comes straight from a flop here, so that the layout can
  // place the flops beside the macro. The front end sits at the far side of
  // the block, and its long net gave the macro inputs less hold slack after
  // routing than the placement estimate.
  wire                 ram_en = cap_wr_go | (rep_rd_go & ~rep_stop);
  wire [GA_CAP_AW-1:0] ram_addr = cap_wr_go ? cap_word_q : rep_rd_addr;
  wire [   CAP_DW-1:0] ram_wdata = {fe_smp, cap_pack_q};
  wire [   CAP_DW-1:0] ram_rdata;

  reg                  ram_en_q;
  reg                  ram_we_q;
  reg  [GA_CAP_AW-1:0] ram_addr_q;
  reg  [   CAP_DW-1:0] ram_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_en_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      ram_en_q <= ram_en;
      ram_we_q <= cap_wr_go;
    end
  end

  always @(posedge clk) begin
    ram_addr_q  <= ram_addr;
    ram_wdata_q <= ram_wdata;
  end

  ga_sram_1p #(
      .AW(GA_CAP_AW),
      .DW(CAP_DW)
  ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en_q),
      .ram_we   (ram_we_q),
      .ram_addr (ram_addr_q),
      .ram_wdata(ram_wdata_q),
      .ram_rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read data alignment
  // ---------------------------------------------------------------------------
  // The word of x_n is held one cycle until the word of x_n+1024 arrives,
  // then both are loaded and shifted out one sample per beat.
  reg              rep_rd_s0;
  reg              rep_rd_b_s0;
  reg              rep_rd_s1;
  reg              rep_rd_b_s1;
  reg              rep_rd_s2;
  reg              rep_rd_b_s2;
  reg [CAP_DW-1:0] rep_word_s2;
  reg [CAP_DW-1:0] rep_hold_a_q;
  reg [CAP_DW-1:0] rep_smp_a_q;
  reg [CAP_DW-1:0] rep_smp_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_rd_s0   <= 1'b0;
      rep_rd_b_s0 <= 1'b0;
      rep_rd_s1   <= 1'b0;
      rep_rd_b_s1 <= 1'b0;
      rep_rd_s2   <= 1'b0;
      rep_rd_b_s2 <= 1'b0;
    end else begin
      rep_rd_s0   <= rep_rd_go & ~rep_stop;
      rep_rd_b_s0 <= rep_rd_b;
      rep_rd_s1   <= rep_rd_s0 & ~rep_stop;
      rep_rd_b_s1 <= rep_rd_b_s0;
      rep_rd_s2   <= rep_rd_s1 & ~rep_stop;
      rep_rd_b_s2 <= rep_rd_b_s1;
    end
  end

  always @(posedge clk) begin
    if (rep_rd_s1) begin
      rep_word_s2 <= ram_rdata;
    end

    if (rep_rd_s2 && !rep_rd_b_s2) begin
      rep_hold_a_q <= rep_word_s2;
    end

    if (rep_rd_s2 && rep_rd_b_s2) begin
      rep_smp_a_q <= rep_hold_a_q;
      rep_smp_b_q <= rep_word_s2;
    end else begin
      rep_smp_a_q <= {{GA_SMP_W{1'b0}}, rep_smp_a_q[CAP_DW-1:GA_SMP_W]};
      rep_smp_b_q <= {{GA_SMP_W{1'b0}}, rep_smp_b_q[CAP_DW-1:GA_SMP_W]};
    end
  end

  // ---------------------------------------------------------------------------
  // Beat pipeline
  // ---------------------------------------------------------------------------
  // Beat n enters stage 0 three cycles after replay cycle n, which puts it in
  // stage 2 together with its samples.
  reg rep_beat_rd_q;
  reg rep_beat_pre_q;
  reg rep_beat_s0;
  reg rep_beat_s1;
  reg rep_beat_s2;
  reg rep_beat_s3;
  reg rep_beat_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_beat_rd_q  <= 1'b0;
      rep_beat_pre_q <= 1'b0;
      rep_beat_s0    <= 1'b0;
      rep_beat_s1    <= 1'b0;
      rep_beat_s2    <= 1'b0;
      rep_beat_s3    <= 1'b0;
      rep_beat_s4    <= 1'b0;
    end else if (rep_stop) begin
      rep_beat_rd_q  <= 1'b0;
      rep_beat_pre_q <= 1'b0;
      rep_beat_s0    <= 1'b0;
      rep_beat_s1    <= 1'b0;
      rep_beat_s2    <= 1'b0;
      rep_beat_s3    <= 1'b0;
      rep_beat_s4    <= 1'b0;
    end else begin
      rep_beat_rd_q  <= rep_run_q;
      rep_beat_pre_q <= rep_beat_rd_q;
      rep_beat_s0    <= rep_beat_pre_q;
      rep_beat_s1    <= rep_beat_s0;
      rep_beat_s2    <= rep_beat_s1;
      rep_beat_s3    <= rep_beat_s2;
      rep_beat_s4    <= rep_beat_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Wipe-off of x_n and x_n+1024
  // ---------------------------------------------------------------------------
  // The oscillator of x_n+1024 starts 1024 steps ahead, at 1024 * f.
  wire [GA_NCO_W-1:0] rep_phase_b_init = seq_cell_freq << GA_WORD_AW;

  ga_capture_wipe u_wipe_a (
      .clk            (clk),
      .rst_n          (rst_n),
      .wipe_load      (rep_accept),
      .wipe_phase_init({GA_NCO_W{1'b0}}),
      .wipe_step      (seq_cell_freq),
      .wipe_adv_s0    (rep_beat_s0),
      .wipe_smp_s2    (rep_smp_a_q[GA_SMP_W-1:0]),
      .wipe_re_s4     (cap_rep_a_re),
      .wipe_im_s4     (cap_rep_a_im)
  );

  ga_capture_wipe u_wipe_b (
      .clk            (clk),
      .rst_n          (rst_n),
      .wipe_load      (rep_accept),
      .wipe_phase_init(rep_phase_b_init),
      .wipe_step      (seq_cell_freq),
      .wipe_adv_s0    (rep_beat_s0),
      .wipe_smp_s2    (rep_smp_b_q[GA_SMP_W-1:0]),
      .wipe_re_s4     (cap_rep_b_re),
      .wipe_im_s4     (cap_rep_b_im)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign cap_done      = cap_done_q;
  assign cap_valid     = cap_valid_q;
  assign cap_len       = cap_len_q;
  assign cap_busy      = cap_busy_q;
  assign cap_fe_run    = cap_fe_run_q;
  assign cap_rep_valid = rep_beat_s4;

endmodule
