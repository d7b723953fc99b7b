// =============================================================================
// ga_trk_corr_tic.v : block sequence, TIC check and count difference
// =============================================================================

module ga_trk_corr_tic #(
    parameter integer BLOCK_WORDS = 128
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        regs_enable,
    input  wire        tic_clear,
    // TIC
    input  wire [47:0] regs_tic,
    input  wire [31:0] regs_tic_period,
    input  wire        regs_tic_arm,
    // block handover
    input  wire        buf_blk_valid,
    input  wire        buf_blk_half,
    input  wire [47:0] buf_blk_start,
    // slots and queue
    input  wire        tic_slots_done,
    input  wire        tic_set_load,
    input  wire        tic_last_taken,
    input  wire        tic_sample_load,
    input  wire [47:0] tic_cmd_sample,
    output wire        tic_busy,
    output wire        tic_half,
    output wire        tic_seek,
    output wire        tic_idle,
    output wire        tic_set_req,
    output wire        tic_hit,
    output wire [10:0] tic_pos,
    output wire        tic_cmd_before,
    output wire        tic_cmd_inside,
    output wire [10:0] tic_cmd_pos
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer COUNT_W = GA_TRK_COUNT_W;
  localparam integer POS_W = 7 + GA_TRK_LANE_W;
  localparam integer BLOCK_SMP_I = BLOCK_WORDS * GA_TRK_LANES;

  localparam [COUNT_W:0] BLOCK_SMP = {{(COUNT_W - 30) {1'b0}}, BLOCK_SMP_I[30:0]};

  localparam [2:0] BK_IDLE = 3'd0;
  localparam [2:0] BK_TIC_COPY = 3'd1;
  localparam [2:0] BK_TIC_TEST = 3'd2;
  localparam [2:0] BK_TIC_STEP = 3'd3;
  localparam [2:0] BK_TIC_SEEK = 3'd4;
  localparam [2:0] BK_RUN = 3'd5;
  localparam [2:0] BK_SET = 3'd6;
  localparam [2:0] BK_END = 3'd7;

  reg [        2:0] bk_state;
  reg               bk_half;
  reg [COUNT_W-1:0] bk_start;
  reg               bk_busy;
  reg               bk_hit;
  reg [  POS_W-1:0] bk_pos;
  reg               sample_d;
  reg               cmd_before;
  reg               cmd_inside;
  reg [  POS_W-1:0] cmd_pos;

  // ---------------------------------------------------------------------------
  // Ripple-carry sum
  // ---------------------------------------------------------------------------
  // The sum is built bit by bit, so synthesis keeps a ripple chain, which is
  // much smaller than the parallel-prefix adder of an operator. Its operands
  // all come from registers, so the chain fits the cycle.
  function automatic [COUNT_W:0] ripple_sum;
    input [COUNT_W-1:0] a;
    input [COUNT_W-1:0] b;
    input carry_in;
    integer i;
    reg carry;
    begin
      carry = carry_in;
      for (i = 0; i < COUNT_W; i = i + 1) begin
        ripple_sum[i] = a[i] ^ b[i] ^ carry;
        carry         = (a[i] & b[i]) | (carry & (a[i] ^ b[i]));
      end
      ripple_sum[COUNT_W] = carry;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // TIC
  // ---------------------------------------------------------------------------
  // The block works on its own copy, so a TIC armed while the block runs
  // applies from the next block. Once the block check is made, the copy
  // register takes the command sample of every slot, and it takes the TIC
  // back when the last slot is done, for the step at the set-complete.
  reg  [COUNT_W-1:0] tic_value;
  reg                tic_armed;
  reg                tic_fresh;
  reg  [COUNT_W-1:0] tic_copy;
  reg                tic_copy_armed;
  reg                tic_copy_before;

  wire               sum_step;
  wire [COUNT_W-1:0] sum_b;
  wire [  COUNT_W:0] sum;
  wire [  COUNT_W:0] count_diff;
  wire [COUNT_W-1:0] tic_copy_next;
  wire               tic_step_now;
  wire               tic_step_end;
  wire               in_block;

  // One adder for the TIC step, the TIC at the block start and the command
  // sample of every slot. The step and the test of the TIC take separate
  // cycles.
  assign sum_step = (bk_state == BK_TIC_STEP) || (bk_state == BK_SET);
  assign sum_b = sum_step ? {{(COUNT_W - GA_TRK_WORD_W) {1'b0}}, regs_tic_period} : ~bk_start;
  assign sum = ripple_sum(tic_copy, sum_b, ~sum_step);

  // Borrow in the top bit
  assign count_diff = {~sum[COUNT_W], sum[COUNT_W-1:0]};
  assign tic_copy_next = sum[COUNT_W-1:0];
  assign in_block = !count_diff[COUNT_W] && (count_diff < BLOCK_SMP);

  // A step at the block start goes to the TIC too, unless it was armed
  // again since the copy.
  assign tic_step_now = (bk_state == BK_TIC_STEP) && tic_copy_armed && tic_copy_before;
  assign tic_step_end = tic_set_load & ~tic_fresh & ~regs_tic_arm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tic_value       <= {COUNT_W{1'b0}};
      tic_armed       <= 1'b0;
      tic_fresh       <= 1'b0;
      tic_copy        <= {COUNT_W{1'b0}};
      tic_copy_armed  <= 1'b0;
      tic_copy_before <= 1'b0;
    end else begin
      if (!regs_enable) begin
        tic_armed <= 1'b0;
      end else if (regs_tic_arm) begin
        tic_value <= regs_tic;
        tic_armed <= 1'b1;
        tic_fresh <= 1'b1;
      end else if ((tic_step_now && !tic_fresh) || tic_step_end) begin
        tic_value <= tic_copy_next;
        tic_armed <= (regs_tic_period != {GA_TRK_WORD_W{1'b0}});
      end
      if (bk_state == BK_TIC_TEST) begin
        tic_copy_before <= count_diff[COUNT_W];
      end
      if (bk_state == BK_TIC_COPY) begin
        tic_copy       <= tic_value;
        tic_copy_armed <= tic_armed;
        if (!regs_tic_arm) begin
          tic_fresh <= 1'b0;
        end
      end else if (tic_step_now) begin
        tic_copy       <= tic_copy_next;
        tic_copy_armed <= (regs_tic_period != {GA_TRK_WORD_W{1'b0}});
      end else if (tic_sample_load) begin
        tic_copy <= tic_cmd_sample;
      end else if (bk_state == BK_RUN && tic_slots_done) begin
        tic_copy <= tic_value;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block sequence
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_state <= BK_IDLE;
      bk_half  <= 1'b0;
      bk_start <= {COUNT_W{1'b0}};
      bk_busy  <= 1'b0;
      bk_hit   <= 1'b0;
      bk_pos   <= {POS_W{1'b0}};
    end else begin
      case (bk_state)
        BK_IDLE: begin
          if (buf_blk_valid) begin
            bk_state <= BK_TIC_COPY;
            bk_half  <= buf_blk_half;
            bk_start <= buf_blk_start;
            bk_busy  <= 1'b1;
          end
        end
        BK_TIC_COPY: begin
          bk_state <= BK_TIC_TEST;
        end
        BK_TIC_TEST: begin
          bk_state <= BK_TIC_STEP;
        end
        BK_TIC_STEP: begin
          bk_state <= BK_TIC_SEEK;
        end
        BK_TIC_SEEK: begin
          bk_state <= BK_RUN;
          bk_hit   <= tic_copy_armed && in_block;
          bk_pos   <= count_diff[POS_W-1:0];
        end
        BK_RUN: begin
          if (tic_slots_done) begin
            bk_state <= bk_hit ? BK_SET : BK_END;
          end
        end
        BK_SET: begin
          if (tic_set_load) begin
            bk_state <= BK_END;
          end
        end
        BK_END: begin
          if (tic_last_taken) begin
            bk_state <= BK_IDLE;
            bk_busy  <= 1'b0;
            bk_hit   <= 1'b0;
          end
        end
        default: begin
          bk_state <= BK_IDLE;
        end
      endcase
      if (tic_clear) begin
        bk_state <= BK_IDLE;
        bk_busy  <= 1'b0;
        bk_hit   <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command sample of the slot
  // ---------------------------------------------------------------------------
  // The sample is compared in the cycle after it is read, and the result is
  // held for the slot.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_d   <= 1'b0;
      cmd_before <= 1'b0;
      cmd_inside <= 1'b0;
      cmd_pos    <= {POS_W{1'b0}};
    end else begin
      sample_d <= tic_sample_load && !tic_clear;
      if (sample_d) begin
        cmd_before <= count_diff[COUNT_W];
        cmd_inside <= in_block;
        cmd_pos    <= count_diff[POS_W-1:0];
      end
    end
  end

  assign tic_busy       = bk_busy;
  assign tic_half       = bk_half;
  assign tic_seek       = (bk_state == BK_TIC_SEEK);
  assign tic_idle       = (bk_state == BK_IDLE);
  assign tic_set_req    = (bk_state == BK_SET);
  assign tic_hit        = bk_hit;
  assign tic_pos        = bk_pos;
  assign tic_cmd_before = cmd_before;
  assign tic_cmd_inside = cmd_inside;
  assign tic_cmd_pos    = cmd_pos;

endmodule
