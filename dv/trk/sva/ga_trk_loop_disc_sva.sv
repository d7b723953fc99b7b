// =============================================================================
// ga_trk_loop_disc_sva.sv : magnitude, divider and CORDIC result checks
// =============================================================================

module ga_trk_loop_disc_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        disc_clear,
    input logic        micro_int,
    input logic [ 6:0] eng_step,
    input logic        cordic_start,
    input logic        div_start,
    input logic [23:0] head_ie,
    input logic [23:0] head_qe,
    input logic [23:0] head_ip,
    input logic [23:0] head_qp,
    input logic [23:0] head_il,
    input logic [23:0] head_ql,
    input logic [22:0] mag_e,
    input logic [22:0] mag_l,
    input logic [23:0] dll_num,
    input logic [23:0] dll_den,
    input logic [15:0] cordic_theta,
    input logic        cordic_done,
    input logic [15:0] div_quot,
    input logic        div_done
);

  localparam int CORDIC_MAX = 33;
  localparam int DIV_MAX = 17;
  localparam real TWO_PI = 6.283185307179586;
  localparam real LSB_PER_RAD = 65536.0 / TWO_PI;
  // Table rounding, residual angle and final rounding of the CORDIC, with a
  // small margin for the floating-point reference
  localparam real CORDIC_FIXED = 0.47 + 0.64 + 0.5 + 0.01;

  logic sva_reset_seen = 1'b0;
  logic sva_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_reset_seen <= 1'b1;
  end

  assign sva_rst_n = rst_n & sva_reset_seen & !disc_clear;

  // ---------------------------------------------------------------------------
  // References
  // ---------------------------------------------------------------------------
  function automatic longint mag_ref(logic [23:0] i, logic [23:0] q);
    longint ai = (i[23] ? -longint'($signed(i)) : longint'($signed(i)));
    longint aq = (q[23] ? -longint'($signed(q)) : longint'($signed(q)));
    longint hi = (ai >= aq) ? ai : aq;
    longint lo = (ai >= aq) ? aq : ai;
    return (30 * hi + 15 * lo) >>> 6;
  endfunction

  function automatic longint quot_ref(logic [23:0] num, logic [23:0] den);
    longint n = longint'($signed(num));
    longint s = longint'(den);
    longint m;
    if (s == 0) return 0;
    m = ((n < 0 ? -n : n) << 15) / s;
    if (m > 32767) m = 32767;
    return (n < 0) ? -m : m;
  endfunction

  // The vectoring CORDIC of the specification, 15 iterations on 26-bit x
  // and y with the angle in 2^-20 cycle
  function automatic logic [15:0] cordic_ref(longint ip, longint qp);
    longint table_a[15] = '{131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163,
                            81, 41, 20, 10};
    longint x;
    longint y;
    longint z;
    longint xs;
    longint ys;
    if (ip < 0 && qp >= 0) begin
      x = qp;
      y = -ip;
      z = 262144;
    end else if (ip < 0) begin
      x = -qp;
      y = ip;
      z = -262144;
    end else begin
      x = ip;
      y = qp;
      z = 0;
    end
    for (int i = 0; i < 15; i++) begin
      xs = x >>> i;
      ys = y >>> i;
      if (y >= 0) begin
        x = x + ys;
        y = y - xs;
        z = z + table_a[i];
      end else begin
        x = x - ys;
        y = y + xs;
        z = z - table_a[i];
      end
    end
    return 16'((z + 8) >>> 4);
  endfunction

  longint sva_e_ref;
  longint sva_l_ref;
  longint sva_ip;
  longint sva_qp;
  int     sva_cordic_run;
  int     sva_div_run;
  logic   sva_cordic_busy;
  logic   sva_div_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_cordic_busy <= 1'b0;
      sva_div_busy    <= 1'b0;
      sva_cordic_run  <= 0;
      sva_div_run     <= 0;
    end else begin
      if (micro_int && eng_step == 7'd0) sva_e_ref <= mag_ref(head_ie, head_qe);
      if (micro_int && eng_step == 7'd1) sva_l_ref <= mag_ref(head_il, head_ql);
      if (cordic_start) begin
        sva_ip <= longint'($signed(head_ip));
        sva_qp <= longint'($signed(head_qp));
      end
      if (disc_clear || cordic_done) sva_cordic_busy <= 1'b0;
      else if (cordic_start) sva_cordic_busy <= 1'b1;
      if (disc_clear || div_done) sva_div_busy <= 1'b0;
      else if (div_start) sva_div_busy <= 1'b1;
      sva_cordic_run <= sva_cordic_busy ? sva_cordic_run + 1 : 0;
      sva_div_run    <= sva_div_busy ? sva_div_run + 1 : 0;
    end
  end

  function automatic bit angle_ok(longint ip, longint qp, logic [15:0] theta);
    real r = $sqrt(real'(ip) * real'(ip) + real'(qp) * real'(qp));
    real want;
    real err;
    if (r < 1.0) return 1'b1;
    want = $atan2(real'(qp), real'(ip)) * LSB_PER_RAD;
    err  = real'($signed(theta)) - want;
    while (err >= 32768.0) err = err - 65536.0;
    while (err < -32768.0) err = err + 65536.0;
    if (err < 0.0) err = -err;
    return err <= CORDIC_FIXED + 30.0 / r * LSB_PER_RAD;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  a_mag_early :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(micro_int && div_start) || (longint'(mag_e) == sva_e_ref));

  a_mag_late :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !(micro_int && div_start) || (longint'(mag_l) == sva_l_ref));

  a_div_quot :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !div_done || (longint'($signed(div_quot)) == quot_ref(dll_num, dll_den)));

  a_cordic_exact :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !cordic_done || (cordic_theta == cordic_ref(sva_ip, sva_qp)));

  a_cordic_angle :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !cordic_done || angle_ok(sva_ip, sva_qp, cordic_theta));

  a_cordic_latency :
  assert property (@(posedge clk) disable iff (!sva_rst_n) sva_cordic_run <= CORDIC_MAX);

  a_div_latency :
  assert property (@(posedge clk) disable iff (!sva_rst_n) sva_div_run <= DIV_MAX);

endmodule

bind ga_trk_loop_disc ga_trk_loop_disc_sva u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .disc_clear  (disc_clear),
    .micro_int   (micro_int),
    .eng_step    (eng_step),
    .cordic_start(cordic_start),
    .div_start   (div_start),
    .head_ie     (head_ie),
    .head_qe     (head_qe),
    .head_ip     (head_ip),
    .head_qp     (head_qp),
    .head_il     (head_il),
    .head_ql     (head_ql),
    .mag_e       (mag_e_q),
    .mag_l       (mag_l_q),
    .dll_num     (dll_num),
    .dll_den     (dll_den),
    .cordic_theta(cordic_theta),
    .cordic_done (cordic_done),
    .div_quot    (div_quot),
    .div_done    (div_done)
);
