// =============================================================================
// ga_trk_loop_path_sva.sv : microcode, datapath and loop state RAM checks
// =============================================================================

module ga_trk_loop_path_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       path_clear,
    input logic       micro_start,
    input logic       micro_int,
    input logic       int_take,
    input logic       cmd_start,
    input logic       uc_rd,
    input logic       uc_wr,
    input logic [1:0] uc_row,
    input logic       uc_cf,
    input logic [2:0] uc_cf_word,
    input logic       space_read,
    input logic       uc_mac_go,
    input logic [9:0] uc_mac,
    input logic       uc_acc_we,
    input logic       uc_tmp_we,
    input logic [8:0] uc_src,
    input logic       uc_sh_gain,
    input logic [2:0] uc_term,
    input logic       uc_sh_lock,
    input logic       uc_cap_filt,
    input logic       uc_cap_row2,
    input logic       cf_cap,
    input logic [2:0] cf_word,
    input logic       path_wait,
    input logic       path_last,
    input logic       path_ram_en,
    input logic       path_ram_we,
    input logic [7:0] path_ram_addr
);

  localparam logic [7:0] CF_FIRST = 8'd192;
  localparam logic [7:0] CF_LAST = 8'd223;
  localparam int WAIT_MAX = 32;

  logic sva_reset_seen = 1'b0;
  logic sva_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_reset_seen <= 1'b1;
  end

  assign sva_rst_n = rst_n & sva_reset_seen & !path_clear;

  wire sva_micro = micro_start || micro_int;
  wire sva_cf_read = path_ram_en && !path_ram_we && path_ram_addr >= CF_FIRST;
  wire sva_gain_pass = sva_micro && (uc_mac[0] || uc_mac[1] || uc_mac[2]);

  // ---------------------------------------------------------------------------
  // Coefficient words seen in this update
  // ---------------------------------------------------------------------------
  // Word 3 must have been captured before any step uses its fields.
  logic [6:3] sva_seen;
  logic sva_row2;
  int unsigned sva_wait_run;

  // A product is ready from the fifth cycle after its pass until the first
  // cycle of the next pass has written the product register.
  logic [4:1] sva_go;
  logic       sva_p_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_go      <= '0;
      sva_p_ready <= 1'b0;
    end else begin
      sva_go <= {sva_go[3:1], uc_mac_go};
      if (sva_go[1]) begin
        sva_p_ready <= 1'b0;
      end else if (sva_go[4]) begin
        sva_p_ready <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_seen     <= '0;
      sva_row2     <= 1'b0;
      sva_wait_run <= 0;
    end else begin
      if (int_take || path_clear) begin
        sva_row2 <= 1'b0;
      end else if (uc_cap_row2) begin
        sva_row2 <= 1'b1;
      end

      if (int_take || cmd_start || path_clear) begin
        sva_seen <= '0;
      end else if (cf_cap && cf_word >= 3'd3 && cf_word <= 3'd6) begin
        sva_seen[cf_word] <= 1'b1;
      end
      sva_wait_run <= path_wait ? sva_wait_run + 1 : 0;
    end
  end

  // ---------------------------------------------------------------------------
  // RAM use of a step
  // ---------------------------------------------------------------------------
  a_one_ram_use :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      $onehot0({uc_rd, uc_wr, uc_cf || space_read}));

  a_ram_use_micro :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(uc_rd || uc_wr || uc_cf) || sva_micro);

  a_no_coef_write :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(path_ram_en && path_ram_we) || (path_ram_addr < CF_FIRST));

  a_coef_rows :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(uc_cf || space_read) || (path_ram_addr >= CF_FIRST && path_ram_addr <= CF_LAST));

  a_coef_word :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !uc_cf || (uc_cf_word <= 3'd6));

  // ---------------------------------------------------------------------------
  // Operands ready when used
  // ---------------------------------------------------------------------------
  // A gain enters the multiplier straight from the RAM output, so the step
  // before each gain pass reads a gain word.
  a_gain_read :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_gain_pass |-> $past(sva_cf_read && path_ram_addr[2:0] <= 3'd3));

  // The multiplier holds its operands for four cycles.
  a_pass_spacing :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      uc_mac_go |=> !uc_mac_go [* 3]);

  a_pass_micro :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !uc_mac_go || sva_micro);

  a_product_ready :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(sva_micro && uc_src[0] && (uc_acc_we || uc_tmp_we)) || sva_p_ready);

  // Fields other than those of word 3 are used straight from the RAM output,
  // so the step before each use reads their word: word 4 or 5 for a gain
  // shift, word 5 for COS_THR, LOCK_N and LOST_N, word 6 for PWR_THR.
  wire [2:0] sva_shift_word = (uc_term == 3'd6) ? 3'd5 : 3'd4;
  wire sva_cos_pass = sva_micro && (uc_mac[5] || uc_mac[6] || uc_mac[7]);
  wire sva_limit_use = micro_int && uc_wr && (uc_row == 2'd1);

  a_shift_read :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      (sva_micro && uc_sh_gain) |->
      $past(sva_cf_read) && ($past(path_ram_addr[2:0]) == sva_shift_word));

  a_cos_read :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_cos_pass |-> $past(sva_cf_read && path_ram_addr[2:0] == 3'd5));

  a_limit_read :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      sva_limit_use |-> $past(sva_cf_read && path_ram_addr[2:0] == 3'd5));

  a_power_read :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      (micro_int && uc_cap_filt) |-> $past(sva_cf_read && path_ram_addr[2:0] == 3'd6));

  a_lock_seen :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(micro_int && uc_sh_lock) || sva_seen[3]);

  a_spacing_seen :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(micro_start && path_last) || sva_seen[3]);

  // An update reads coefficient words only once row 2 has named its set.
  a_row2_first :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(micro_int && uc_cf) || sva_row2);

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!sva_rst_n) sva_wait_run <= WAIT_MAX);

endmodule

bind ga_trk_loop_path ga_trk_loop_path_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .path_clear   (path_clear),
    .micro_start  (micro_start),
    .micro_int    (micro_int),
    .int_take     (int_take),
    .cmd_start     (cmd_start),
    .uc_rd        (uc_rd),
    .uc_wr        (uc_wr),
    .uc_row       (uc_row),
    .uc_cf        (uc_cf),
    .uc_cf_word   (uc_cf_word),
    .space_read   (space_read),
    .uc_mac_go    (uc_mac_go),
    .uc_mac       (uc_mac),
    .uc_acc_we    (uc_acc_we),
    .uc_tmp_we    (uc_tmp_we),
    .uc_src       (uc_src),
    .uc_sh_gain   (uc_sh_gain),
    .uc_term      (uc_term),
    .uc_sh_lock   (uc_sh_lock),
    .uc_cap_filt  (uc_cap_filt),
    .uc_cap_row2  (uc_cap_row2),
    .cf_cap       (cf_cap_q),
    .cf_word      (cf_word_q),
    .path_wait    (path_wait),
    .path_last    (path_last),
    .path_ram_en  (path_ram_en),
    .path_ram_we  (path_ram_we),
    .path_ram_addr(path_ram_addr)
);
