// =============================================================================
// ga_fft_bank_prop.sv : bank exclusivity property and its invariants
// =============================================================================

module ga_fft_bank_prop #(
    parameter integer LOG2N = 11
) (
    input wire             clk,
    input wire             rst_n,
    input wire             seq_abort,
    // banks
    input wire             bank0_rd,
    input wire             bank0_wr,
    input wire             bank1_rd,
    input wire             bank1_wr,
    // controller
    input wire [      2:0] ctl_state,
    input wire             ctl_code,
    input wire [      5:0] ctl_pass,
    input wire [LOG2N-2:0] ctl_rd_cnt,
    input wire             ctl_rd_skip,
    input wire [LOG2N-2:0] ctl_tag_cnt,
    input wire [LOG2N-2:0] ctl_ret_cnt,
    input wire             ctl_rd_issue,
    input wire             ctl_done_s11,
    input wire             ctl_pass_end,
    input wire             ctl_last_pass,
    input wire             ctl_grant_ok,
    input wire             rep_take,
    input wire             load_take,
    // pass mode
    input wire             md_load,
    input wire             md_p10,
    input wire             md_code11,
    input wire             md_p20,
    input wire             md_pair_in,
    input wire             md_pair_out,
    input wire             md_bank_wr,
    input wire [      3:0] md_pos,
    // bank requests
    input wire             rd_en_s0,
    input wire             rd_bank_s0,
    input wire             wr_en_s10,
    input wire             wr_bank_s10,
    // token pipeline
    input wire             rd_en_s1,
    input wire [      9:2] tok,
    input wire [      9:3] half,
    input wire             p10v_s5,
    input wire             pend_s10
);

  // ---------------------------------------------------------------------------
  // Sizes and pass numbers
  // ---------------------------------------------------------------------------
  localparam integer WORD_W = LOG2N - 1;
  localparam integer WORDS = 1 << WORD_W;
  localparam integer CNT_W = WORD_W + 3;
  localparam integer T_W = $clog2(2 * WORDS + 16) + 1;
  localparam [T_W-1:0] T_MAX = {T_W{1'b1}};

  localparam [5:0] PASS_MID = LOG2N - 1;
  localparam [5:0] PASS_LAST = 2 * LOG2N - 2;
  localparam [5:0] PASS_LOAD = 6'd32;
  localparam [5:0] PASS_CODE_LAST = 6'd32 + LOG2N;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_STREAM = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_GRANT = 3'd4;

  // ---------------------------------------------------------------------------
  // Schedule helpers
  // ---------------------------------------------------------------------------
  // Events of a pass fall at first, first + step, ... for count events, with
  // step 1, or 2 when paced is set. hit tells whether one falls at t, ahead
  // counts those before t.
  function automatic hit(input [T_W-1:0] t, input [T_W-1:0] first, input [T_W-1:0] count,
                         input paced);
    reg [T_W-1:0] offset;
    begin
      offset = t - first;
      hit = (t >= first) && (paced ? (!offset[0] && offset <= 2 * (count - 1))
                                   : (offset <= count - 1));
    end
  endfunction

  function automatic [T_W-1:0] ahead(input [T_W-1:0] t, input [T_W-1:0] first,
                                     input [T_W-1:0] count, input paced);
    reg [T_W-1:0] offset;
    reg [T_W-1:0] number;
    begin
      offset = t - first;
      number = (t <= first) ? {T_W{1'b0}} : paced ? ((offset + 1'b1) >> 1) : offset;
      ahead  = (number > count) ? count : number;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pass kinds
  // ---------------------------------------------------------------------------
  wire st_idle = (ctl_state == ST_IDLE);
  wire st_stream = (ctl_state == ST_STREAM);
  wire st_run = (ctl_state == ST_RUN);
  wire st_wait = (ctl_state == ST_WAIT);
  wire st_grant = (ctl_state == ST_GRANT);

  wire kind_p0 = !ctl_code && (ctl_pass == 6'd0);
  wire kind_p10 = !ctl_code && (ctl_pass == PASS_MID);
  wire kind_p20 = !ctl_code && (ctl_pass == PASS_LAST);
  wire kind_load = ctl_code && (ctl_pass == PASS_LOAD);
  wire kind_code11 = ctl_code && (ctl_pass == PASS_CODE_LAST);
  wire kind_plain = !kind_p0 && !kind_p10 && !kind_p20 && !kind_load && !kind_code11;
  wire kind_stream = kind_p0 || kind_load;

  wire run_phase = st_run || (st_wait && !kind_stream);
  wire p0_phase = (st_stream || st_wait) && kind_p0;
  wire load_phase = (st_stream || st_wait) && kind_load;

  // ---------------------------------------------------------------------------
  // Ghost counters
  // ---------------------------------------------------------------------------
  // run_time is the cycle of the run phase, zero in its first RUN cycle. A
  // pass that ends before P20 hands over to GRANT, so P20 starts its run
  // phase at the grant. words_in counts the words read or streamed in since
  // the pass began, without the wrap of ctl_rd_cnt.
  wire next_run_entry = !seq_abort && ((st_wait && ctl_pass_end && !ctl_last_pass &&
      !(!ctl_code && (ctl_pass == PASS_LAST - 1))) || (st_grant && ctl_grant_ok));
  wire word_in = ctl_rd_issue || rep_take || load_take;

  reg [T_W-1:0] run_time;
  reg [WORD_W+1:0] words_in;

  always @(posedge clk) begin
    if (next_run_entry) begin
      run_time <= {T_W{1'b0}};
    end else if (run_time != T_MAX) begin
      run_time <= run_time + 1'b1;
    end

    if (!rst_n || seq_abort || ctl_pass_end || st_idle) begin
      words_in <= {(WORD_W + 2) {1'b0}};
    end else if (word_in) begin
      words_in <= words_in + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Token counts
  // ---------------------------------------------------------------------------
  function automatic [CNT_W-1:0] ones(input [9:3] bits, input integer top);
    integer stage;
    begin
      ones = {CNT_W{1'b0}};
      for (stage = 3; stage <= top; stage = stage + 1) begin
        ones = ones + bits[stage];
      end
    end
  endfunction

  wire [CNT_W-1:0] past_s2 = words_in - tok[2];
  wire [CNT_W-1:0] past_s9 = past_s2 - ones(tok[9:3], 9);
  wire [CNT_W-1:0] pair_ret = {past_s9[CNT_W-1:1], 1'b0} - pend_s10;
  wire [      9:3] p0_half;

  genvar stage;
  generate
    for (stage = 3; stage <= 9; stage = stage + 1) begin : g_p0_half
      wire [CNT_W-1:0] index = past_s2 - ones(tok[9:3], stage);
      assign p0_half[stage] = index[0];
    end
  endgenerate

  wire           empty = !rd_en_s0 && !rd_en_s1 && (tok == 8'd0) && !p10v_s5 && !pend_s10;

  // ---------------------------------------------------------------------------
  // Run phase schedule
  // ---------------------------------------------------------------------------
  // Word m is read at m, or at 2m in P10. It sits in stage sX at read + X + 1,
  // and in P10 its two products follow one cycle apart from s6 on.
  wire [T_W-1:0] t = run_time;
  wire           paced = kind_p10;
  wire [T_W-1:0] read_last = paced ? 2 * WORDS - 2 : WORDS - 1;
  wire [T_W-1:0] ret_first = (kind_code11 || kind_p20) ? 10 : 11;
  wire [T_W-1:0] ret_last = paced ? 2 * WORDS + 9 : ret_first + WORDS - 1;

  wire [    9:2] run_tok;
  wire [    9:3] run_half;

  generate
    for (stage = 2; stage <= 5; stage = stage + 1) begin : g_word_stage
      wire [T_W-1:0] index = ahead(t, stage + 1, WORDS, paced);
      assign run_tok[stage] = hit(t, stage + 1, WORDS, paced);
      if (stage >= 3) begin : g_half
        assign run_half[stage] = index[0];
      end
    end
    for (stage = 6; stage <= 9; stage = stage + 1) begin : g_product_stage
      wire [T_W-1:0] index = ahead(t, stage + 1, WORDS, 1'b0);
      if (stage == 9) begin : g_last
        assign run_tok[stage]  = paced ? hit(t, 11, WORDS, 1'b1) : hit(t, 10, WORDS, 1'b0);
        assign run_half[stage] = paced || index[0];
      end else begin : g_inner
        assign run_tok[stage]  = hit(t, stage + 1, paced ? 2 * WORDS : WORDS, 1'b0);
        assign run_half[stage] = paced ? hit(t, stage + 2, WORDS, 1'b1) : index[0];
      end
    end
  endgenerate

  wire run_s0 = hit(t, 1, WORDS, paced);
  wire run_s1 = hit(t, 2, WORDS, paced);
  wire run_p10v = paced && hit(t, 7, WORDS, 1'b1);
  wire run_pend = kind_plain && hit(t, 12, WORDS / 2, 1'b1);
  wire run_wr = (kind_plain || paced) && hit(t, 12, WORDS, paced);
  wire [T_W-1:0] run_rd_cnt = ahead(t, 0, WORDS, paced);
  wire [T_W-1:0] run_tag_cnt = ahead(t, 3, WORDS, paced);
  wire [T_W-1:0] run_ret_cnt = ahead(t, ret_first, WORDS, paced);

  // ---------------------------------------------------------------------------
  // Bank exclusivity
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      bank0_one_access : assert (!(bank0_rd && bank0_wr));
      bank1_one_access : assert (!(bank1_rd && bank1_wr));
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // These are proved with the property and make it inductive. A run phase
  // never stalls, so every control register in it is pinned to its value at
  // run_time. P0 and the code load take beats with gaps, so there the token
  // pipeline is tied to the word counts instead. Idle and grant are empty.
  wire quiet = st_idle || st_grant;
  wire ending = ctl_done_s11 || ctl_pass_end;
  wire one_ending = ctl_done_s11 != ctl_pass_end;
  wire pass_in_range = ctl_code ? (ctl_pass >= PASS_LOAD && ctl_pass <= PASS_CODE_LAST)
                                : (ctl_pass <= PASS_LAST);
  wire stream_words_ok = st_stream ? (words_in < WORDS) : (words_in == WORDS);
  wire p0_retired = st_wait && past_s9 == WORDS && !pend_s10;

  always @(posedge clk) begin
    if (rst_n) begin
      // control encoding
      state_legal : assert (ctl_state <= ST_GRANT);
      pass_legal : assert (pass_in_range);
      pos_legal : assert (md_pos < WORD_W);
      stream_kind : assert (!st_stream || kind_stream);
      run_kind : assert (!st_run || !kind_stream);
      grant_kind : assert (!st_grant || kind_p20);
      mode_load : assert (st_idle || md_load == kind_load);
      mode_p10 : assert (st_idle || md_p10 == kind_p10);
      mode_code11 : assert (st_idle || md_code11 == kind_code11);
      mode_p20 : assert (st_idle || md_p20 == kind_p20);
      mode_pair_in : assert (st_idle || md_pair_in == (kind_plain || kind_p20));
      mode_pair_out : assert (st_idle || md_pair_out == (kind_plain || kind_p0));
      mode_bank_wr :
      assert (st_idle || md_bank_wr == (kind_plain || kind_p0 || kind_load || paced));

      // bank of the request in flight
      rd_bank_cnt : assert (!rd_en_s0 || rd_bank_s0 == !ctl_rd_cnt[0]);
      wr_bank_cnt : assert (!wr_en_s10 || md_load || wr_bank_s10 == !ctl_ret_cnt[0]);
      rd_cnt_ghost : assert (ctl_rd_cnt == words_in[WORD_W-1:0]);

      // idle and grant
      quiet_counts : assert (!quiet || (words_in == 0 && ctl_tag_cnt == 0 && ctl_ret_cnt == 0));
      quiet_pipe : assert (!quiet || (empty && !wr_en_s10 && !ending && !ctl_rd_skip));

      // code load stream
      load_pipe : assert (!load_phase || (empty && ctl_tag_cnt == 0 && !ctl_rd_skip));
      load_ret : assert (!load_phase || ctl_ret_cnt == words_in[WORD_W-1:0]);
      load_count : assert (!load_phase || stream_words_ok);
      load_end : assert (!load_phase || (st_wait ? one_ending : !ending));

      // P0 stream
      p0_reads : assert (!p0_phase || (!rd_en_s0 && !rd_en_s1 && !p10v_s5 && !ctl_rd_skip));
      p0_count : assert (!p0_phase || stream_words_ok);
      p0_tag : assert (!p0_phase || (words_in >= tok[2] && ctl_tag_cnt == past_s2[WORD_W-1:0]));
      p0_order : assert (!p0_phase || past_s2 >= ones(tok[9:3], 9));
      p0_halves : assert (!p0_phase || (half & tok[9:3]) == (p0_half & tok[9:3]));
      p0_ret : assert (!p0_phase || ctl_ret_cnt == pair_ret[WORD_W-1:0]);
      p0_pend : assert (!p0_phase || !pend_s10 || (!past_s9[0] && past_s9 >= 2));
      p0_end : assert (!p0_phase || ending == p0_retired);
      end_once : assert (!(ctl_done_s11 && ctl_pass_end));

      // run phases
      run_length : assert (!run_phase || t <= ret_last + 2);
      run_state : assert (!run_phase || st_run == (t <= read_last));
      run_skip : assert (!run_phase || ctl_rd_skip == (t[0] && t <= read_last + 1));
      run_words : assert (!run_phase || words_in == run_rd_cnt);
      run_rd_en : assert (!run_phase || (rd_en_s0 == run_s0 && rd_en_s1 == run_s1));
      run_tokens : assert (!run_phase || tok == run_tok);
      run_halves : assert (!run_phase || (half & tok[9:3]) == (run_half & tok[9:3]));
      run_p10v_bit : assert (!run_phase || p10v_s5 == run_p10v);
      run_pend_bit : assert (!run_phase || pend_s10 == run_pend);
      run_wr_en : assert (!run_phase || wr_en_s10 == run_wr);
      run_tag : assert (!run_phase || ctl_tag_cnt == run_tag_cnt[WORD_W-1:0]);
      run_ret : assert (!run_phase || ctl_ret_cnt == run_ret_cnt[WORD_W-1:0]);
      run_done : assert (!run_phase || ctl_done_s11 == (t == ret_last + 1));
      run_end : assert (!run_phase || ctl_pass_end == (t == ret_last + 2));
    end
  end

endmodule

bind ga_fft ga_fft_bank_prop #(
    .LOG2N(LOG2N)
) u_bank_prop (
    .clk(clk),
    .rst_n(rst_n),
    .seq_abort(seq_abort),
    .bank0_rd(bank0_rd),
    .bank0_wr(bank0_wr),
    .bank1_rd(bank1_rd),
    .bank1_wr(bank1_wr),
    .ctl_state(ctl_state),
    .ctl_code(ctl_code),
    .ctl_pass(ctl_pass),
    .ctl_rd_cnt(ctl_rd_cnt),
    .ctl_rd_skip(ctl_rd_skip),
    .ctl_tag_cnt(ctl_tag_cnt),
    .ctl_ret_cnt(ctl_ret_cnt),
    .ctl_rd_issue(ctl_rd_issue),
    .ctl_done_s11(ctl_done_s11),
    .ctl_pass_end(ctl_pass_end),
    .ctl_last_pass(ctl_last_pass),
    .ctl_grant_ok(ctl_grant_ok),
    .rep_take(rep_take),
    .load_take(load_take),
    .md_load(md_load),
    .md_p10(md_p10),
    .md_code11(md_code11),
    .md_p20(md_p20),
    .md_pair_in(md_pair_in),
    .md_pair_out(md_pair_out),
    .md_bank_wr(md_bank_wr),
    .md_pos(4'(md_pos)),
    .rd_en_s0(rd_en_s0),
    .rd_bank_s0(rd_bank_s0),
    .wr_en_s10(wr_en_s10),
    .wr_bank_s10(wr_bank_s10),
    .rd_en_s1(u_dp.rd_en_s1),
    .tok({
      u_dp.dp_tok_s9,
      u_dp.dp_tok_s8,
      u_dp.dp_tok_s7,
      u_dp.dp_tok_s6,
      u_dp.dp_tok_s5,
      u_dp.dp_tok_s4,
      u_dp.dp_tok_s3,
      u_dp.dp_tok_s2
    }),
    .half({
      u_dp.dp_half_s9,
      u_dp.dp_half_s8,
      u_dp.dp_half_s7,
      u_dp.dp_half_s6,
      u_dp.dp_half_s5,
      u_dp.dp_half_s4,
      u_dp.dp_half_s3
    }),
    .p10v_s5(u_dp.dp_p10v_s5),
    .pend_s10(u_dp.dp_pend_s10)
);
