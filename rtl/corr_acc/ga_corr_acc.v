// =============================================================================
// ga_corr_acc.v : magnitude and non-coherent accumulation
// =============================================================================

module ga_corr_acc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_abort,
    input  wire        seq_acc_first,
    // output stream of the transform
    input  wire        fft_p20_start,
    input  wire [ 6:0] fft_cell_exp,
    input  wire        fft_out_valid,
    input  wire [ 9:0] fft_out_idx,
    input  wire [15:0] fft_out_a_re,
    input  wire [15:0] fft_out_a_im,
    input  wire [15:0] fft_out_b_re,
    input  wire [15:0] fft_out_b_im,
    output wire        acc_p20_done,
    output wire [ 6:0] acc_exp,
    // scan read port
    input  wire        seq_peak_grant,
    input  wire        peak_rd_en,
    input  wire [ 8:0] peak_rd_addr,
    output wire [71:0] acc_rd_data
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer ACC_SH_W = 5;
  localparam integer ACC_SLOT_W = GA_IDX_W;
  localparam integer ACC_ROW_W = GA_ACC_AW - 1;
  localparam integer ACC_PH_W = 2;
  localparam integer ACC_PAD_W = GA_ACC_W - GA_MAG_W;
  localparam integer ACC_SLOT_WR_BIT = 1;
  localparam integer ACC_SLOT_LANE_BIT = 0;

  localparam [ACC_SH_W-1:0] ACC_SH_MAX = 5'd31;
  localparam [ACC_SLOT_W-1:0] ACC_LAST_SLOT = 11'd1027;

  // ---------------------------------------------------------------------------
  // Pass setup
  // ---------------------------------------------------------------------------
  // The shifts are fixed for the whole pass. A first millisecond sets the
  // old-word shift to its maximum, which clears the unread old word.
  reg                 acc_pass;
  reg                 acc_first;
  reg  [GA_EXP_W-1:0] acc_exp_q;
  reg  [ACC_SH_W-1:0] acc_old_sh;
  reg  [ACC_SH_W-1:0] acc_mag_sh;

  wire [GA_EXP_W-1:0] acc_exp_max;
  wire [GA_EXP_W-1:0] acc_exp_new;
  wire [GA_EXP_W-1:0] acc_old_diff;
  wire [GA_EXP_W-1:0] acc_mag_diff;
  wire                acc_old_clear;
  wire                acc_mag_clear;
  wire [ACC_SH_W-1:0] acc_old_sh_new;
  wire [ACC_SH_W-1:0] acc_mag_sh_new;
  wire                acc_last_slot;

  assign acc_exp_max    = (fft_cell_exp > acc_exp_q) ? fft_cell_exp : acc_exp_q;
  assign acc_exp_new    = seq_acc_first ? fft_cell_exp : acc_exp_max;
  assign acc_old_diff   = acc_exp_new - acc_exp_q;
  assign acc_mag_diff   = acc_exp_new - fft_cell_exp;
  assign acc_old_clear  = seq_acc_first | (|acc_old_diff[GA_EXP_W-1:ACC_SH_W]);
  assign acc_mag_clear  = |acc_mag_diff[GA_EXP_W-1:ACC_SH_W];
  assign acc_old_sh_new = acc_old_clear ? ACC_SH_MAX : acc_old_diff[ACC_SH_W-1:0];
  assign acc_mag_sh_new = acc_mag_clear ? ACC_SH_MAX : acc_mag_diff[ACC_SH_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_pass   <= 1'b0;
      acc_first  <= 1'b0;
      acc_exp_q  <= {GA_EXP_W{1'b0}};
      acc_old_sh <= {ACC_SH_W{1'b0}};
      acc_mag_sh <= {ACC_SH_W{1'b0}};
    end else if (seq_abort) begin
      acc_pass <= 1'b0;
    end else if (fft_p20_start) begin
      acc_pass   <= 1'b1;
      acc_first  <= seq_acc_first;
      acc_exp_q  <= acc_exp_new;
      acc_old_sh <= acc_old_sh_new;
      acc_mag_sh <= acc_mag_sh_new;
    end else if (acc_last_slot) begin
      acc_pass <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat pipeline control
  // ---------------------------------------------------------------------------
  // Lane a adds in stage 3 and lane b in stage 4, so their row writes fall on
  // different cycles.
  wire                acc_beat_s0;
  reg                 acc_vld_s1;
  reg                 acc_vld_s2;
  reg                 acc_vld_s3;
  reg                 acc_vld_s4;
  reg  [ACC_PH_W-1:0] acc_ph_s1;
  reg  [ACC_PH_W-1:0] acc_ph_s2;
  reg  [ACC_PH_W-1:0] acc_ph_s3;
  reg  [ACC_PH_W-1:0] acc_ph_s4;

  assign acc_beat_s0 = fft_out_valid & acc_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_vld_s1 <= 1'b0;
      acc_vld_s2 <= 1'b0;
      acc_vld_s3 <= 1'b0;
      acc_vld_s4 <= 1'b0;
      acc_ph_s1  <= {ACC_PH_W{1'b0}};
      acc_ph_s2  <= {ACC_PH_W{1'b0}};
      acc_ph_s3  <= {ACC_PH_W{1'b0}};
      acc_ph_s4  <= {ACC_PH_W{1'b0}};
    end else if (seq_abort) begin
      acc_vld_s1 <= 1'b0;
      acc_vld_s2 <= 1'b0;
      acc_vld_s3 <= 1'b0;
      acc_vld_s4 <= 1'b0;
    end else begin
      acc_vld_s1 <= acc_beat_s0;
      acc_vld_s2 <= acc_vld_s1;
      acc_vld_s3 <= acc_vld_s2;
      acc_vld_s4 <= acc_vld_s3;
      acc_ph_s1  <= fft_out_idx[ACC_PH_W-1:0];
      acc_ph_s2  <= acc_ph_s1;
      acc_ph_s3  <= acc_ph_s2;
      acc_ph_s4  <= acc_ph_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Magnitudes
  // ---------------------------------------------------------------------------
  wire [GA_MAG_W-1:0] acc_mag_a_s3;
  wire [GA_MAG_W-1:0] acc_mag_b_s3;
  reg  [GA_MAG_W-1:0] acc_mag_b_s4;

  ga_corr_acc_mag u_mag_a (
      .clk       (clk),
      .mag_re_s0 (fft_out_a_re),
      .mag_im_s0 (fft_out_a_im),
      .mag_out_s3(acc_mag_a_s3)
  );

  ga_corr_acc_mag u_mag_b (
      .clk       (clk),
      .mag_re_s0 (fft_out_b_re),
      .mag_im_s0 (fft_out_b_im),
      .mag_out_s3(acc_mag_b_s3)
  );

  always @(posedge clk) begin
    acc_mag_b_s4 <= acc_mag_b_s3;
  end

  // ---------------------------------------------------------------------------
  // Port schedule
  // ---------------------------------------------------------------------------
  // Slot y is the beat index in stage 1, continued for three cycles after the
  // stream. Lane a adds beat y-2 and lane b beat y-3 in that cycle. Slot
  // 4r+0 reads row r, 4r+1 reads row r+256, 4r+2 writes row r-1 and 4r+3
  // writes row r+255, so every cycle of the port is used once. A read lands
  // in its register just as the previous group has used its last word.
  reg                  acc_sched_s1;
  reg [ACC_SLOT_W-1:0] acc_slot_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_sched_s1 <= 1'b0;
      acc_slot_s1  <= {ACC_SLOT_W{1'b0}};
    end else if (seq_abort) begin
      acc_sched_s1 <= 1'b0;
      acc_slot_s1  <= {ACC_SLOT_W{1'b0}};
    end else if (acc_beat_s0) begin
      acc_sched_s1 <= 1'b1;
      acc_slot_s1  <= {1'b0, fft_out_idx};
    end else if (acc_sched_s1) begin
      acc_sched_s1 <= ~acc_last_slot;
      acc_slot_s1  <= acc_slot_s1 + 1'b1;
    end
  end

  wire                 acc_slot_wr;
  wire                 acc_slot_lane_b;
  wire                 acc_slot_head;
  wire                 acc_slot_tail;
  wire [ACC_ROW_W-1:0] acc_slot_rd_row;
  wire [ACC_ROW_W-1:0] acc_slot_wr_row;
  wire [ACC_ROW_W-1:0] acc_slot_row;
  wire                 acc_rmw_rd;
  wire                 acc_rmw_wr;
  wire                 acc_rmw_rd_a;
  wire                 acc_rmw_rd_b;
  wire                 acc_peak_rd;

  assign acc_last_slot   = acc_sched_s1 & (acc_slot_s1 == ACC_LAST_SLOT);
  assign acc_slot_wr     = acc_slot_s1[ACC_SLOT_WR_BIT];
  assign acc_slot_lane_b = acc_slot_s1[ACC_SLOT_LANE_BIT];
  assign acc_slot_head   = ~|acc_slot_s1[ACC_SLOT_W-1:ACC_PH_W];
  assign acc_slot_tail   = acc_slot_s1[ACC_SLOT_W-1];
  assign acc_slot_rd_row = acc_slot_s1[ACC_ROW_W+ACC_PH_W-1:ACC_PH_W];
  assign acc_slot_wr_row = acc_slot_rd_row - 1'b1;
  assign acc_slot_row    = acc_slot_wr ? acc_slot_wr_row : acc_slot_rd_row;

  // Reads are skipped on a first millisecond and after the stream
  assign acc_rmw_rd      = acc_sched_s1 & ~acc_slot_wr & ~acc_slot_tail & ~acc_first;
  assign acc_rmw_wr      = acc_sched_s1 & acc_slot_wr & ~acc_slot_head;
  assign acc_rmw_rd_a    = acc_rmw_rd & ~acc_slot_lane_b;
  assign acc_rmw_rd_b    = acc_rmw_rd & acc_slot_lane_b;
  assign acc_peak_rd     = seq_peak_grant & peak_rd_en & ~acc_pass;

  // ---------------------------------------------------------------------------
  // Accumulator RAM
  // ---------------------------------------------------------------------------
  wire                    acc_ram_en;
  wire                    acc_ram_we;
  wire [   GA_ACC_AW-1:0] acc_ram_addr;
  wire [GA_ACC_ROW_W-1:0] acc_ram_wdata;
  wire [GA_ACC_ROW_W-1:0] acc_ram_rdata;
  reg  [GA_ACC_ROW_W-1:0] acc_sum_a;
  reg  [GA_ACC_ROW_W-1:0] acc_sum_b;

  assign acc_ram_en    = acc_rmw_rd | acc_rmw_wr | acc_peak_rd;
  assign acc_ram_we    = acc_rmw_wr;
  assign acc_ram_addr  = acc_pass ? {acc_slot_lane_b, acc_slot_row} : peak_rd_addr;
  assign acc_ram_wdata = acc_slot_lane_b ? acc_sum_b : acc_sum_a;

  ga_sram_1p #(
      .AW(GA_ACC_AW),
      .DW(GA_ACC_ROW_W)
  ) u_ram (
      .clk      (clk),
      .ram_en   (acc_ram_en),
      .ram_we   (acc_ram_we),
      .ram_addr (acc_ram_addr),
      .ram_wdata(acc_ram_wdata),
      .ram_rdata(acc_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read data registers
  // ---------------------------------------------------------------------------
  // The scan port register also holds the old lane a row during a pass. The
  // scan never reads while a pass runs, so it costs no extra row register.
  reg                    acc_rd_a_s1;
  reg                    acc_rd_b_s1;
  reg [GA_ACC_ROW_W-1:0] acc_rdata_s2;
  reg [GA_ACC_ROW_W-1:0] acc_old_b_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_rd_a_s1 <= 1'b0;
      acc_rd_b_s1 <= 1'b0;
    end else begin
      acc_rd_a_s1 <= acc_rmw_rd_a | acc_peak_rd;
      acc_rd_b_s1 <= acc_rmw_rd_b;
    end
  end

  always @(posedge clk) begin
    if (acc_rd_a_s1) begin
      acc_rdata_s2 <= acc_ram_rdata;
    end
    if (acc_rd_b_s1) begin
      acc_old_b_s2 <= acc_ram_rdata;
    end
  end

  assign acc_rd_data = acc_rdata_s2;

  // ---------------------------------------------------------------------------
  // Aligned sums
  // ---------------------------------------------------------------------------
  // A shift of 18 or more empties the word, as the alignment rule requires.
  wire [GA_ACC_W-1:0] acc_old_a_s3;
  wire [GA_ACC_W-1:0] acc_old_b_s4;
  wire [GA_ACC_W-1:0] acc_old_part_a_s3;
  wire [GA_ACC_W-1:0] acc_old_part_b_s4;
  wire [GA_ACC_W-1:0] acc_new_part_a_s3;
  wire [GA_ACC_W-1:0] acc_new_part_b_s4;
  wire [GA_ACC_W-1:0] acc_add_a_s3;
  wire [GA_ACC_W-1:0] acc_add_b_s4;

  assign acc_old_a_s3      = acc_rdata_s2[GA_ACC_W*acc_ph_s3+:GA_ACC_W];
  assign acc_old_b_s4      = acc_old_b_s2[GA_ACC_W*acc_ph_s4+:GA_ACC_W];
  assign acc_old_part_a_s3 = acc_old_a_s3 >> acc_old_sh;
  assign acc_old_part_b_s4 = acc_old_b_s4 >> acc_old_sh;
  assign acc_new_part_a_s3 = {{ACC_PAD_W{1'b0}}, acc_mag_a_s3} >> acc_mag_sh;
  assign acc_new_part_b_s4 = {{ACC_PAD_W{1'b0}}, acc_mag_b_s4} >> acc_mag_sh;
  assign acc_add_a_s3      = acc_old_part_a_s3 + acc_new_part_a_s3;
  assign acc_add_b_s4      = acc_old_part_b_s4 + acc_new_part_b_s4;

  always @(posedge clk) begin
    if (acc_vld_s3) begin
      acc_sum_a[GA_ACC_W*acc_ph_s3+:GA_ACC_W] <= acc_add_a_s3;
    end
    if (acc_vld_s4) begin
      acc_sum_b[GA_ACC_W*acc_ph_s4+:GA_ACC_W] <= acc_add_b_s4;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  reg acc_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_done_q <= 1'b0;
    end else begin
      acc_done_q <= acc_last_slot & ~seq_abort;
    end
  end

  assign acc_p20_done = acc_done_q;
  assign acc_exp      = acc_exp_q;

endmodule
