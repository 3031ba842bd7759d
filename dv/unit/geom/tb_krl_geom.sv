// Unit testbench of the xf operators and both geometry phases
module tb_krl_geom;
  import krl_pkg::*;
  import krl_geom_ref_pkg::*;

  localparam krl_cfg_t Cfg = KrlCfgMin;
  localparam int unsigned TagW = tag_w(Cfg);
  localparam int unsigned PosLanes = sfu_pos_lanes(Cfg);
  localparam int unsigned AttrLanes = sfu_attr_lanes(Cfg);
  localparam int unsigned Seed = 7;
  localparam int unsigned NumCycles = 200000;
  localparam int unsigned DiffLat = 5;
  localparam int unsigned SopLat = 6;
  localparam krl_sched_t Sched = krl_schedule(Cfg);
  localparam int unsigned PosLatency = Sched.base_wr;
  localparam int unsigned AttrLatency = Sched.base_rd + 1;
  localparam int unsigned MulShortLat = 3;
  localparam real LogTol = $pow(2.0, -18);
  localparam real LogScale = $pow(2.0, LogFrac);

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic phase_q;
  longint unsigned cycle = 0;
  int errors = 0;
  bit drive_en = 1'b1;
  int resets_done = 0;

  always #5 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_q <= 1'b0;
    else phase_q <= ~phase_q;
  end

  always_ff @(posedge clk) cycle <= cycle + 1;

  function automatic bit same_fp(logic [31:0] x, logic [31:0] y);
    if (x[30:0] == '0 && y[30:0] == '0) return 1'b1;
    return x == y;
  endfunction

  function automatic bit same_xf(xf_t x, xf_t y);
    if (x[XfW-2:0] == '0 && y[XfW-2:0] == '0) return 1'b1;
    return x == y;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL at cycle %0d: %s", cycle, what);
  endtask

  //--------------------------------------------------------------------------
  // Exact difference operator

  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
  } diff_vec_t;

  logic [31:0] td_a, td_b;
  xf_t td_hi, td_lo;
  diff_vec_t td_queue[$];
  int td_checked = 0;

  krl_fp_two_diff #(
      .Latency(DiffLat)
  ) u_td (
      .clk_i(clk),
      .a_i  (td_a),
      .b_i  (td_b),
      .hi_o (td_hi),
      .lo_o (td_lo)
  );

  // Operands are screened upstream: no NaN or infinity, denormals already flushed.
  function automatic logic [31:0] screened(logic [31:0] value);
    if (value[30:23] == 8'hff) return {value[31], 8'hfe, value[22:0]};
    if (value[30:23] == 8'h00) return {value[31], 31'h0};
    return value;
  endfunction

  function automatic diff_vec_t gen_diff();
    diff_vec_t v;
    int kind;
    kind = $urandom_range(0, 6);
    v.a  = rand_fp(-120, 120);
    v.b  = rand_fp(-120, 120);
    case (kind)
      1: v.b = {1'($urandom), v.a[30:0] + 31'($urandom_range(0, 7)) - 31'(3)};
      2: v.b = {1'($urandom), v.a[30:23] - 8'($urandom_range(20, 30)), 23'($urandom)};
      3: v.b = {1'($urandom), 31'h0};
      4: begin
        v.a = rand_fp(-126, -120);
        v.b = rand_fp(-126, -120);
      end
      5: begin
        v.a = rand_fp(125, 127);
        v.b = rand_fp(125, 127);
      end
      6: v.b = {1'($urandom), v.a[30:0] ^ 31'(1 << $urandom_range(0, 22))};
      default: ;
    endcase
    v.a = screened(v.a);
    v.b = screened(v.b);
    return v;
  endfunction

  // The difference of two FP32 values is exact in a double-double, and xf holds both parts.
  task automatic check_diff(diff_vec_t v, xf_t hi, xf_t lo);
    dd_t exact, rest;
    xf_t hi_ref, lo_ref;
    exact  = two_sum(fp_to_real(v.a), -fp_to_real(v.b));
    hi_ref = dd_to_xf(exact);
    rest   = two_sum(exact.hi - xf_to_real(hi_ref), exact.lo);
    lo_ref = dd_to_xf(rest);
    if (!same_xf(hi, hi_ref) || !same_xf(lo, lo_ref)) begin
      fail($sformatf("two_diff %h - %h: got %h %h, expected %h %h", v.a, v.b, hi, lo, hi_ref, lo_ref
           ));
    end
    td_checked++;
  endtask

  always @(posedge clk) begin
    diff_vec_t v;
    if (td_queue.size() > DiffLat) begin
      v = td_queue.pop_front();
      check_diff(v, td_hi, td_lo);
    end
    v = gen_diff();
    td_a <= v.a;
    td_b <= v.b;
    td_queue.push_back(v);
  end

  //--------------------------------------------------------------------------
  // Sum-of-products operators

  typedef struct {
    logic [31:0] a[];
    logic [31:0] b[];
    bit neg[];
    bit strict;
  } sop_vec_t;

  function automatic sop_vec_t gen_sop(int terms);
    sop_vec_t v;
    int kind, base_a, base_b, spread;
    v.a = new[terms];
    v.b = new[terms];
    v.neg = new[terms];
    v.strict = 1'b1;
    kind = $urandom_range(0, 7);
    base_a = $urandom_range(0, 100) - 60;
    base_b = $urandom_range(0, 100) - 40;
    spread = 20;
    for (int i = 0; i < terms; i++) begin
      v.a[i]   = rand_fp(base_a, base_a + spread);
      v.b[i]   = rand_fp(base_b, base_b + spread);
      v.neg[i] = 1'($urandom);
    end
    case (kind)
      // near-cancelling pairs
      1, 2: begin
        for (int i = 0; i + 1 < terms; i += 2) begin
          v.a[i+1]   = v.a[i];
          v.b[i+1]   = {v.b[i][31], v.b[i][30:0] + 31'($urandom_range(0, 4)) - 31'(2)};
          v.neg[i+1] = !v.neg[i];
        end
      end
      // exponents spread past the window
      3: begin
        v.strict = 1'b0;
        for (int i = 0; i < terms; i++) v.a[i] = rand_fp(-60, 60);
      end
      // a product against an addend at any distance, which loses bits in one term only
      4: begin
        for (int i = 2; i < terms; i++) v.a[i] = 32'h0;
        v.a[1] = rand_fp(base_a + base_b - 70, base_a + base_b + 70);
        v.b[1] = 32'h3f80_0000;
      end
      // exact ties
      5: begin
        for (int i = 2; i < terms; i++) v.a[i] = 32'h0;
        v.b[0]   = 32'h3f80_0000;
        v.b[1]   = 32'h3f80_0000;
        v.neg[0] = 1'b0;
        v.neg[1] = 1'b0;
        v.a[1]   = {v.a[0][31], v.a[0][30:23] - 8'd24, 23'h0};
      end
      // far beyond the FP32 range at both ends, so products lose bits below the window
      6: begin
        v.strict = 1'b0;
        for (int i = 0; i < terms; i++) begin
          if ($urandom_range(0, 1) == 1) begin
            v.a[i] = rand_fp(60, 127);
            v.b[i] = rand_fp(60, 127);
          end else begin
            v.a[i] = rand_fp(-126, -60);
            v.b[i] = rand_fp(-80, -40);
          end
        end
      end
      7: v.a[$urandom_range(0, terms-1)] = 32'h8000_0000;
      default: ;
    endcase
    for (int i = 0; i < terms; i++) begin
      v.a[i] = screened(v.a[i]);
      v.b[i] = screened(v.b[i]);
    end
    return v;
  endfunction

  // A sum just below a power of two that rounds up into the next binade. It draws no random
  // numbers, so that the random vectors stay the same.
  function automatic sop_vec_t gen_sop_carry(int terms, longint unsigned step);
    sop_vec_t v;
    logic [7:0] exponent;
    v.a = new[terms];
    v.b = new[terms];
    v.neg = new[terms];
    v.strict = 1'b1;
    exponent = 8'(40 + step % 160);
    for (int i = 0; i < terms; i++) begin
      v.a[i]   = 32'h0;
      v.b[i]   = 32'h3f80_0000;
      v.neg[i] = step[0];
    end
    v.a[0] = {1'b0, exponent, 23'h7f_ffff};
    v.a[1] = {1'b0, exponent - 8'd24, 23'h40_0000};
    return v;
  endfunction

  int sop_checked[6] = '{0, 0, 0, 0, 0, 0};
  int sop_loose[6] = '{0, 0, 0, 0, 0, 0};
  int sop_not_nearest[6] = '{0, 0, 0, 0, 0, 0};
  real sop_worst_loose[6] = '{0.0, 0.0, 0.0, 0.0, 0.0, 0.0};

  task automatic check_sop(int index, sop_vec_t v, xf_t got);
    dd_t exact;
    xf_t expected;
    real err;
    exact = sum_products(v.a, v.b, v.neg);
    expected = dd_to_xf(exact);
    sop_checked[index]++;
    if (v.strict) begin
      if (!same_xf(got, expected)) begin
        fail($sformatf("sop%0d: got %h expected %h (%e)", v.a.size(), got, expected, exact.hi));
      end
    end else begin
      sop_loose[index]++;
      if (!same_xf(got, expected)) sop_not_nearest[index]++;
      if (expected[XfW-2:0] != '0) begin
        err = xf_ulp_error(got, exact);
        if (err > sop_worst_loose[index]) sop_worst_loose[index] = err;
        if (err > 1.0) fail($sformatf("sop%0d wide: %f ulp", v.a.size(), err));
      end
    end
  endtask

  xf_t [7:0] sop8_a, sop8_b;
  logic [7:0] sop8_neg;
  xf_t sop8_res;
  xf_t [2:0] sop3_a, sop3_b;
  logic [2:0] sop3_neg;
  xf_t sop3_res;
  xf_t [1:0] sop2_a, sop2_b;
  logic [1:0] sop2_neg;
  xf_t sop2_res;
  // b starts at 1.0, because the unit checks it for a power of two from the first clock
  xf_t [3:0] sop4p_a, sop4p_b = {4{XfOne}};
  logic [3:0] sop4p_neg;
  xf_t sop4p_res;
  xf_t mul_a, mul_b;
  logic mul_neg;
  xf_t mul_res, mul_short_res;
  sop_vec_t sop8_queue[$], sop3_queue[$], sop2_queue[$], sop4p_queue[$], mul_queue[$];
  sop_vec_t mul_short_queue[$];

  krl_fp_sop #(
      .NumTerms(8),
      .Latency (SopLat)
  ) u_sop8 (
      .clk_i(clk),
      .a_i  (sop8_a),
      .b_i  (sop8_b),
      .neg_i(sop8_neg),
      .res_o(sop8_res)
  );

  krl_fp_sop #(
      .NumTerms(3),
      .Latency (SopLat)
  ) u_sop3 (
      .clk_i(clk),
      .a_i  (sop3_a),
      .b_i  (sop3_b),
      .neg_i(sop3_neg),
      .res_o(sop3_res)
  );

  krl_fp_sop #(
      .NumTerms(2),
      .Latency (SopLat)
  ) u_sop2 (
      .clk_i(clk),
      .a_i  (sop2_a),
      .b_i  (sop2_b),
      .neg_i(sop2_neg),
      .res_o(sop2_res)
  );

  // Powers of two as every b, as in q = 2 e1 - e2 from the edge pairs
  krl_fp_sop #(
      .NumTerms   (4),
      .Latency    (SopLat),
      .PowerOfTwoB(1'b1)
  ) u_sop4p (
      .clk_i(clk),
      .a_i  (sop4p_a),
      .b_i  (sop4p_b),
      .neg_i(sop4p_neg),
      .res_o(sop4p_res)
  );

  krl_fp_mul #(
      .Latency(SopLat)
  ) u_mul (
      .clk_i(clk),
      .a_i  (mul_a),
      .b_i  (mul_b),
      .neg_i(mul_neg),
      .res_o(mul_res)
  );

  // The same products with the shortest latency
  krl_fp_mul #(
      .Latency(MulShortLat)
  ) u_mul_short (
      .clk_i(clk),
      .a_i  (mul_a),
      .b_i  (mul_b),
      .neg_i(mul_neg),
      .res_o(mul_short_res)
  );

  // One product of a two-term vector, which is always rounded exactly. Every eighth b is
  // near 2 / a, so that the rounding often carries into the exponent.
  function automatic sop_vec_t gen_mul();
    sop_vec_t pair, v;
    pair = gen_sop(2);
    v.a = new[1];
    v.b = new[1];
    v.neg = new[1];
    v.a[0] = pair.a[$urandom_range(0, 1)];
    v.b[0] = pair.b[0];
    v.neg[0] = pair.neg[0];
    v.strict = 1'b1;
    if ($urandom_range(0, 7) == 0 && v.a[0][30:23] != 8'h00) begin
      v.b[0] = dd_to_fp(dd_of(2.0 / fp_to_real(v.a[0])));
    end
    return v;
  endfunction

  always @(posedge clk) begin
    sop_vec_t v;
    if (sop4p_queue.size() > SopLat) check_sop(3, sop4p_queue.pop_front(), sop4p_res);
    if (mul_queue.size() > SopLat) check_sop(4, mul_queue.pop_front(), mul_res);
    if (mul_short_queue.size() > MulShortLat) begin
      check_sop(5, mul_short_queue.pop_front(), mul_short_res);
    end
    v = gen_sop(4);
    for (int i = 0; i < 4; i++) begin
      v.b[i] = {v.b[i][31:23], 23'h0};
      sop4p_a[i]   <= fp_to_xf(v.a[i]);
      sop4p_b[i]   <= fp_to_xf(v.b[i]);
      sop4p_neg[i] <= v.neg[i];
    end
    sop4p_queue.push_back(v);
    v = gen_mul();
    mul_a   <= fp_to_xf(v.a[0]);
    mul_b   <= fp_to_xf(v.b[0]);
    mul_neg <= v.neg[0];
    mul_queue.push_back(v);
    mul_short_queue.push_back(v);
  end

  always @(posedge clk) begin
    sop_vec_t v;
    if (sop8_queue.size() > SopLat) check_sop(0, sop8_queue.pop_front(), sop8_res);
    if (sop3_queue.size() > SopLat) check_sop(1, sop3_queue.pop_front(), sop3_res);
    if (sop2_queue.size() > SopLat) check_sop(2, sop2_queue.pop_front(), sop2_res);
    v = gen_sop(8);
    if (cycle % 1024 == 512) v = gen_sop_carry(8, cycle / 1024);
    for (int i = 0; i < 8; i++) begin
      sop8_a[i]   <= fp_to_xf(v.a[i]);
      sop8_b[i]   <= fp_to_xf(v.b[i]);
      sop8_neg[i] <= v.neg[i];
    end
    sop8_queue.push_back(v);
    v = gen_sop(3);
    if (cycle % 1024 == 512) v = gen_sop_carry(3, cycle / 1024);
    for (int i = 0; i < 3; i++) begin
      sop3_a[i]   <= fp_to_xf(v.a[i]);
      sop3_b[i]   <= fp_to_xf(v.b[i]);
      sop3_neg[i] <= v.neg[i];
    end
    sop3_queue.push_back(v);
    v = gen_sop(2);
    if (cycle % 1024 == 512) v = gen_sop_carry(2, cycle / 1024);
    for (int i = 0; i < 2; i++) begin
      sop2_a[i]   <= fp_to_xf(v.a[i]);
      sop2_b[i]   <= fp_to_xf(v.b[i]);
      sop2_neg[i] <= v.neg[i];
    end
    sop2_queue.push_back(v);
  end

  //--------------------------------------------------------------------------
  // Position phase

  logic pos_valid;
  logic [TagW-1:0] pos_tag;
  krl_pos_in_t pos_in;
  krl_sfu_req_t [PosLanes-1:0] pos_sfu_req;
  krl_sfu_rsp_t [PosLanes-1:0] pos_sfu_rsp;
  logic pos_ok_valid;
  logic [TagW-1:0] pos_ok_tag;
  logic pos_out_valid;
  logic [TagW-1:0] pos_out_tag;
  krl_cone_base_t pos_out;
  logic [2:0] pos_feature_wr;

  krl_geom_pos #(
      .Cfg(Cfg)
  ) u_pos (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .phase_i       (phase_q),
      .in_valid_i    (pos_valid),
      .in_tag_i      (pos_tag),
      .in_i          (pos_in),
      .sfu_req_o     (pos_sfu_req),
      .sfu_rsp_i     (pos_sfu_rsp),
      .pos_ok_valid_o(pos_ok_valid),
      .pos_ok_tag_o  (pos_ok_tag),
      .base_wr_o     (pos_out_valid),
      .base_wr_tag_o (pos_out_tag),
      .base_o        (pos_out),
      .qdir_wr_o     (pos_feature_wr[0]),
      .qdir_wr_tag_o (),
      .qdir_o        (),
      .f_wr_o        (pos_feature_wr[1]),
      .f_wr_tag_o    (),
      .f_o           (),
      .aniso_wr_o    (pos_feature_wr[2]),
      .aniso_wr_tag_o(),
      .aniso_o       ()
  );

  tb_krl_sfu_model #(
      .Lanes(PosLanes)
  ) u_pos_sfu (
      .clk_i(clk),
      .req_i(pos_sfu_req),
      .rsp_o(pos_sfu_rsp)
  );

  typedef struct {
    krl_pos_in_t in;
    logic [TagW-1:0] tag;
    longint unsigned cycle;
    bit thin;
    bit deep_thin;
  } pos_item_t;

  pos_item_t pos_queue[$], pos_ok_queue[$];
  xf_t [2:0] cross_seen[$];
  xf_t dd_seen[$], cd_seen[$], cc_seen[$], whit_seen[$];
  int pos_checked = 0;
  int pos_grazing = 0;
  int cross_not_nearest = 0;
  int whit_not_nearest = 0;
  real worst_cross = 0.0, worst_cc = 0.0, worst_cd = 0.0, worst_dd = 0.0, worst_whit = 0.0;
  real worst_cc_exact = 0.0, worst_cd_exact = 0.0;
  real worst_log_w = 0.0, worst_log_cc = 0.0, worst_log_cd = 0.0, worst_log_dd = 0.0;
  real thin_cz = 0.0, thin_cz_err = -1.0;
  int deep_thin_checked = 0;

  function automatic logic [31:0] fp_of(real x);
    return real_to_fp(x);
  endfunction

  function automatic real rand_unit();
    return (real'($urandom_range(0, 2000000)) / 1000000.0) - 1.0;
  endfunction

  function automatic krl_pos_in_t gen_pos(output bit thin, output bit deep_thin);
    krl_pos_in_t in;
    real scale, offset, stretch, along;
    real origin[3], v1[3], v2[3], dir_scale;
    int area_exp, aspect_exp, pick;
    pick = $urandom_range(0, 199);
    thin = pick == 0;
    deep_thin = pick == 1;
    area_exp = $urandom_range(0, 50) - 30;
    aspect_exp = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 24) : 0;
    scale = $pow(2.0, real'(area_exp) / 2.0);
    stretch = $pow(2.0, real'(aspect_exp) / 2.0);
    offset = scale * stretch * ($pow(2.0, $urandom_range(0, 16))) *
        ($urandom_range(0, 3) == 0 ? 0.0 : 1.0);
    along = real'($urandom_range(0, 1000)) / 1000.0;
    for (int k = 0; k < 3; k++) begin
      origin[k] = offset * rand_unit();
      v1[k] = scale * stretch * rand_unit();
      v2[k] = scale / stretch * rand_unit();
    end
    for (int k = 0; k < 3; k++) begin
      in.pos[0][k] = fp_of(origin[k]);
      in.pos[1][k] = fp_of(origin[k] + v1[k]);
      in.pos[2][k] = fp_of(origin[k] + along * v1[k] + v2[k]);
    end
    dir_scale = $pow(2.0, int'($urandom_range(0, 12)) - 6);
    for (int k = 0; k < 3; k++) in.dir[k] = fp_of(dir_scale * rand_unit());
    if (in.dir[0][30:0] == '0 && in.dir[1][30:0] == '0) in.dir[2] = fp_of(dir_scale);
    in.w = rand_fp(-20, 10);
    in.gamma = rand_fp(-12, 0);
    in.t = rand_fp(-4, 12);
    in.t[31] = 1'b0;
    // A cone near its focus makes w + gamma * t cancel.
    if ($urandom_range(0, 7) == 0) begin
      in.w =
          fp_of(-fp_to_real(in.gamma) * fp_to_real(in.t) * (1.0 + rand_unit() * ($pow(2.0, -12))));
    end
    if (thin) begin
      in.pos[0] = {32'h0, 32'h0, fp_of(-3.0 * ($pow(2.0, -26)))};
      in.pos[1] = {32'h0, fp_of(1.0), fp_of(1.0)};
      in.pos[2] = {32'h0, fp_of(0.5 + $pow(2.0, -23)), fp_of(0.5)};
      in.dir = {fp_of(1.0), 32'h0, 32'h0};
    end
    // c_z = 2^-1 - 2^-55 is left in whole units of a window whose lost products lie about
    // 2^100 below it.
    if (deep_thin) begin
      in.pos[0] = {32'h0, fp_of($pow(2.0, -46)), fp_of($pow(2.0, -100))};
      in.pos[1] = {32'h0, fp_of($pow(2.0, 45)), fp_of($pow(2.0, 45))};
      in.pos[2] = {32'h0, fp_of($pow(2.0, 46)), fp_of($pow(2.0, 46))};
      in.dir = {fp_of(1.0), 32'h0, 32'h0};
    end
    // The intake scales the direction before the position phase.
    in.dir = fp32_dir_scale(in.dir);
    return in;
  endfunction

  function automatic dd_t exact_edge(krl_pos_in_t in, int vertex, int axis);
    return two_sum(fp_to_real(in.pos[vertex][axis]), -fp_to_real(in.pos[0][axis]));
  endfunction

  function automatic dd_t exact_cross(dd_t p, dd_t q, dd_t r, dd_t s);
    return dd_add(dd_mul(p, q), dd_neg(dd_mul(r, s)));
  endfunction

  function automatic real log_of(krl_log_t value);
    return real'(value) / LogScale;
  endfunction

  task automatic track(inout real worst, input real value);
    if (value > worst) worst = value;
  endtask

  task automatic check_pos(pos_item_t item);
    dd_t e1[3], e2[3], c[3], cc, cd, dd, whit, cc_dut, cd_dut;
    xf_t [2:0] c_got;
    xf_t dd_got, cd_got, cc_got, whit_got, whit_ref;
    real err, dir_len, c_len, nd, tol;
    real dir[3];
    c_got = cross_seen.pop_front();
    dd_got = dd_seen.pop_front();
    cd_got = cd_seen.pop_front();
    cc_got = cc_seen.pop_front();
    whit_got = whit_seen.pop_front();

    for (int k = 0; k < 3; k++) begin
      e1[k] = exact_edge(item.in, 1, k);
      e2[k] = exact_edge(item.in, 2, k);
    end
    c[0] = exact_cross(e1[1], e2[2], e1[2], e2[1]);
    c[1] = exact_cross(e1[2], e2[0], e1[0], e2[2]);
    c[2] = exact_cross(e1[0], e2[1], e1[1], e2[0]);
    for (int k = 0; k < 3; k++) begin
      if (!same_xf(c_got[k], dd_to_xf(c[k]))) cross_not_nearest++;
      err = xf_ulp_error(c_got[k], c[k]);
      track(worst_cross, err);
      if (err > 1.0) fail($sformatf("c[%0d] off by %f ulp", k, err));
    end
    if (item.thin) begin
      thin_cz = xf_to_real(c_got[2]);
      thin_cz_err = xf_ulp_error(c_got[2], c[2]);
    end
    if (item.deep_thin) begin
      if (!same_xf(c_got[2], dd_to_xf(c[2]))) begin
        fail($sformatf(
             "deep thin triangle c_z %h, exact value rounds to %h", c_got[2], dd_to_xf(c[2])));
      end
      deep_thin_checked++;
    end

    // Dot products against the exact values and against the exact sums of the rounded c
    cc = dd_of(0.0);
    cd = dd_of(0.0);
    dd = dd_of(0.0);
    cc_dut = dd_of(0.0);
    cd_dut = dd_of(0.0);
    for (int k = 0; k < 3; k++) dir[k] = dir_scaled(item.in.dir, k);
    for (int k = 0; k < 3; k++) begin
      cc = dd_add(cc, dd_mul(c[k], c[k]));
      cd = dd_add(cd, dd_mul(c[k], dd_of(dir[k])));
      dd = dd_add(dd, two_prod(dir[k], dir[k]));
      cc_dut = dd_add(cc_dut, two_prod(xf_to_real(c_got[k]), xf_to_real(c_got[k])));
      cd_dut = dd_add(cd_dut, two_prod(xf_to_real(c_got[k]), dir[k]));
    end
    c_len = $sqrt(cc.hi);
    dir_len = $sqrt(dd.hi);
    nd = (c_len == 0.0) ? 0.0 : abs_real(cd.hi) / (c_len * dir_len);

    err = xf_ulp_error(dd_got, dd);
    track(worst_dd, err);
    if (err > 0.5) fail($sformatf("d.d off by %f ulp", err));
    if (cc_dut.hi != 0.0) begin
      err = xf_ulp_error(cc_got, cc_dut);
      track(worst_cc, err);
      if (err > 0.5) fail($sformatf("c.c off by %f ulp from its rounded c", err));
      track(worst_cc_exact, xf_ulp_error(cc_got, cc));
    end
    if (cd_dut.hi != 0.0) begin
      err = xf_ulp_error(cd_got, cd_dut);
      track(worst_cd, err);
      if (err > 0.5) fail($sformatf("c.d off by %f ulp from its rounded c", err));
    end

    whit = dd_add(two_prod(fp_to_real(item.in.gamma), fp_to_real(item.in.t)),
                  dd_of(fp_to_real(item.in.w)));
    // w_hit is rounded once and flushed below 2^-126
    whit_ref = dd_to_xf(whit);
    if (abs_real(xf_to_real(whit_ref)) < $pow(2.0, -126)) whit_ref = '0;
    if (!same_xf(whit_got, whit_ref)) whit_not_nearest++;
    if (whit_ref[XfW-2:0] != '0) track(worst_whit, xf_ulp_error(whit_got, whit));

    // Cone table row
    if (pos_out_tag != item.tag) fail("position tag");
    if (pos_out.w_hit != xf_to_fp32(whit_got)) fail("w_hit differs from the value sent to the SFU");
    if (pos_out.w_zero != (whit_got[XfW-2:0] == '0)) fail("w_zero");
    if (pos_out.cc_zero != (abs_real(xf_to_real(cc_got)) < $pow(2.0, -126))) fail("cc_zero");
    if (pos_out.cd_zero != (cd_got[XfW-2:0] == '0)) fail("cd_zero");
    if (whit.hi != 0.0 && !pos_out.w_zero) begin
      err = abs_real(log_of(pos_out.log_w) - log2_real(whit.hi));
      track(worst_log_w, err);
      if (err > LogTol) fail($sformatf("log_w off by %e", err));
    end
    if (dd.hi != 0.0) begin
      err = abs_real(log_of(pos_out.log_dd) - log2_real(dd.hi));
      track(worst_log_dd, err);
      if (err > LogTol) fail($sformatf("log_dd off by %e", err));
    end
    if (cc.hi != 0.0 && !pos_out.cc_zero) begin
      err = abs_real(log_of(pos_out.log_cc) - log2_real(cc.hi));
      track(worst_log_cc, err);
      if (err > LogTol) fail($sformatf("log_cc off by %e", err));
    end
    // c.d inherits the rounding of c, amplified by 1 / |n.d|
    if (nd >= $pow(2.0, -10) && !pos_out.cd_zero) begin
      err = abs_real(log_of(pos_out.log_cd) - log2_real(cd.hi));
      tol = LogTol + 4.0 * ($pow(2.0, -24)) / nd * 1.4427;
      track(worst_log_cd, err);
      track(worst_cd_exact, ulp_error(cd_got, cd));
      if (err > tol) fail($sformatf("log_cd off by %e (|n.d| %e)", err, nd));
    end else begin
      pos_grazing++;
    end
    pos_checked++;
  endtask

  always @(posedge clk) begin
    pos_item_t item;
    if (!rst_n) begin
      pos_valid <= 1'b0;
      pos_queue.delete();
      pos_ok_queue.delete();
      cross_seen.delete();
      dd_seen.delete();
      cd_seen.delete();
      cc_seen.delete();
      whit_seen.delete();
    end else begin
      if (pos_sfu_req[0].valid && !phase_q) begin
        dd_seen.push_back(pos_sfu_req[0].operand);
        cd_seen.push_back(pos_sfu_req[1].operand);
      end
      if (pos_sfu_req[0].valid && phase_q) begin
        whit_seen.push_back(pos_sfu_req[0].operand);
        cc_seen.push_back(pos_sfu_req[1].operand);
      end
      if (u_pos.valid_q[u_pos.DotCycle+1]) cross_seen.push_back(u_pos.cross_q);
      if (pos_feature_wr != '0) fail("feature group written in the minimal build");
      if (pos_ok_valid) begin
        if (pos_ok_queue.size() == 0) begin
          fail("unexpected tag report");
        end else begin
          item = pos_ok_queue.pop_front();
          if (cycle - item.cycle != longint'(Sched.pos_ok)) fail("tag report cycle");
          if (pos_ok_tag != item.tag) fail("tag report tag");
        end
      end
      if (pos_out_valid) begin
        if (pos_queue.size() == 0) begin
          fail("unexpected position result");
        end else begin
          item = pos_queue.pop_front();
          if (cycle - item.cycle != longint'(PosLatency)) fail("position latency");
          check_pos(item);
        end
      end
      pos_valid <= 1'b0;
      if (drive_en && phase_q && $urandom_range(0, 3) != 0) begin
        item.in = gen_pos(item.thin, item.deep_thin);
        item.tag = TagW'($urandom);
        item.cycle = cycle + 1;
        pos_valid <= 1'b1;
        pos_in <= item.in;
        pos_tag <= item.tag;
        pos_queue.push_back(item);
        pos_ok_queue.push_back(item);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Attribute phase

  logic attr_valid;
  krl_attr_in_t attr_in;
  krl_sfu_req_t [AttrLanes-1:0] attr_sfu_req;
  krl_sfu_rsp_t [AttrLanes-1:0] attr_sfu_rsp;
  logic attr_out_valid;
  krl_attr_out_t attr_out;
  krl_cone_base_t attr_base;
  krl_cone_qdir_t attr_qdir;
  fp32_t attr_f;
  krl_cone_aniso_t attr_aniso;

  krl_geom_attr #(
      .Cfg(Cfg)
  ) u_attr (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .phase_i    (phase_q),
      .in_valid_i (attr_valid),
      .in_i       (attr_in),
      .base_i     (attr_base),
      .qdir_i     (attr_qdir),
      .f_i        (attr_f),
      .aniso_i    (attr_aniso),
      .sfu_req_o  (attr_sfu_req),
      .sfu_rsp_i  (attr_sfu_rsp),
      .out_valid_o(attr_out_valid),
      .out_o      (attr_out)
  );

  tb_krl_sfu_model #(
      .Lanes(AttrLanes)
  ) u_attr_sfu (
      .clk_i(clk),
      .req_i(attr_sfu_req),
      .rsp_o(attr_sfu_rsp)
  );

  typedef struct {
    krl_attr_in_t in;
    krl_cone_base_t base;
    longint unsigned cycle;
  } attr_item_t;

  attr_item_t attr_queue[$], base_queue[$];
  xf_t auv_seen[$], area_seen[$];
  int attr_checked = 0, attr_errors_seen = 0, attr_zero_seen = 0;
  int auv_not_nearest = 0;
  real worst_auv = 0.0, worst_log_auv = 0.0, worst_log_wh = 0.0;

  function automatic logic [31:0] flush(logic [31:0] value);
    return value[30:23] == 8'h00 ? {value[31], 31'h0} : value;
  endfunction

  function automatic krl_attr_in_t gen_attr();
    krl_attr_in_t in;
    real scale, stretch, offset, along;
    real origin[2], v1[2], v2[2];
    int kind;
    in = '0;
    in.info = $bits(in.info)'({$urandom, $urandom});
    in.record.nrm = {$urandom, $urandom, $urandom};
    scale = $pow(2.0, int'($urandom_range(0, 24)) - 20);
    stretch = ($urandom_range(0, 2) == 0) ? $pow(2.0, real'($urandom_range(0, 24)) / 2.0) : 1.0;
    offset = $pow(2.0, int'($urandom_range(0, 14)) - 4) * ($urandom_range(0, 3) == 0 ? 0.0 : 1.0);
    along = real'($urandom_range(0, 1000)) / 1000.0;
    for (int j = 0; j < 2; j++) begin
      origin[j] = offset * rand_unit();
      v1[j] = scale * stretch * rand_unit();
      v2[j] = scale / stretch * rand_unit();
      in.record.uv[0][j] = fp_of(origin[j]);
      in.record.uv[1][j] = fp_of(origin[j] + v1[j]);
      in.record.uv[2][j] = fp_of(origin[j] + along * v1[j] + v2[j]);
    end
    kind = $urandom_range(0, 49);
    case (kind)
      0:
      in.record.uv[$urandom_range(0, 2)][$urandom_range(0, 1)] = {1'($urandom), 8'hff,
                                                                  23'($urandom)};
      1:
      in.record.uv[$urandom_range(0, 2)][$urandom_range(0, 1)] = {1'($urandom), 8'h00,
                                                                  23'($urandom)};
      2: in.record.uv[2] = in.record.uv[0];
      3: in.record.uv[2] = in.record.uv[1];
      4: begin
        in.record.uv[0] = {fp_of($pow(2.0, -46)), fp_of($pow(2.0, -100))};
        in.record.uv[1] = {fp_of($pow(2.0, 45)), fp_of($pow(2.0, 45))};
        in.record.uv[2] = {fp_of($pow(2.0, 46)), fp_of($pow(2.0, 46))};
      end
      default: ;
    endcase
    in.desc.width_m1  = 16'($urandom);
    in.desc.height_m1 = 16'($urandom);
    if ($urandom_range(0, 9) == 0)
      in.desc.width_m1 = ($urandom_range(0, 1) == 0) ? 16'h0 : 16'hffff;
    if ($urandom_range(0, 9) == 0)
      in.desc.height_m1 = ($urandom_range(0, 1) == 0) ? 16'h0 : 16'hffff;
    return in;
  endfunction

  task automatic check_attr(attr_item_t item);
    logic [31:0] uv[3][2];
    xf_t auv_got, area_got;
    dd_t du1, dv1, du2, dv2, auv;
    real area, err;
    bit record_err;
    auv_got = auv_seen.pop_front();
    area_got = area_seen.pop_front();
    record_err = 1'b0;
    for (int k = 0; k < 3; k++) begin
      for (int j = 0; j < 2; j++) begin
        uv[k][j] = flush(item.in.record.uv[k][j]);
        if (uv[k][j][30:23] == 8'hff) record_err = 1'b1;
      end
    end
    if (attr_out.info != item.in.info) fail("info passthrough");
    if (attr_out.cone != item.base) fail("base group passthrough");
    if (attr_out.record_err != record_err) fail("record_err");
    area = real'(32'(item.in.desc.width_m1) + 1) * real'(32'(item.in.desc.height_m1) + 1);
    if (area_got != real_to_xf(area)) fail($sformatf("W*H %h for %f", area_got, area));
    err = abs_real(log_of(attr_out.log_wh) - log2_real(area));
    track(worst_log_wh, err);
    if (err > LogTol) fail($sformatf("log_wh off by %e", err));
    if (record_err) begin
      attr_errors_seen++;
    end else begin
      du1 = two_sum(fp_to_real(uv[1][0]), -fp_to_real(uv[0][0]));
      dv1 = two_sum(fp_to_real(uv[1][1]), -fp_to_real(uv[0][1]));
      du2 = two_sum(fp_to_real(uv[2][0]), -fp_to_real(uv[0][0]));
      dv2 = two_sum(fp_to_real(uv[2][1]), -fp_to_real(uv[0][1]));
      auv = exact_cross(du1, dv2, du2, dv1);
      if (!same_xf(auv_got, dd_to_xf(auv))) auv_not_nearest++;
      err = xf_ulp_error(auv_got, auv);
      track(worst_auv, err);
      if (err > 1.0) fail($sformatf("A_uv off by %f ulp", err));
      if (attr_out.auv_zero != (abs_real(xf_to_real(auv_got)) < $pow(2.0, -126))) begin
        fail("auv_zero");
      end
      if (attr_out.auv_zero) begin
        attr_zero_seen++;
      end else begin
        err = abs_real(log_of(attr_out.log_auv) - log2_real(auv.hi));
        track(worst_log_auv, err);
        if (err > LogTol) fail($sformatf("log_auv off by %e", err));
      end
    end
    attr_checked++;
  endtask

  always @(posedge clk) begin
    attr_item_t item;
    if (!rst_n) begin
      attr_valid <= 1'b0;
      attr_queue.delete();
      base_queue.delete();
      auv_seen.delete();
      area_seen.delete();
    end else begin
      if (attr_sfu_req[0].valid && phase_q) auv_seen.push_back(attr_sfu_req[0].operand);
      if (attr_sfu_req[0].valid && !phase_q) area_seen.push_back(attr_sfu_req[0].operand);
      if (attr_out_valid) begin
        if (attr_queue.size() == 0) begin
          fail("unexpected attribute result");
        end else begin
          item = attr_queue.pop_front();
          if (cycle - item.cycle != longint'(AttrLatency)) fail("attribute latency");
          check_attr(item);
        end
      end
      // The base group is there in its data cycle only, and the groups of other builds never.
      attr_base <= $bits(attr_base)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      attr_qdir <= $bits(
          attr_qdir
      )'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
      attr_f <= $urandom;
      attr_aniso <= $bits(
          attr_aniso
      )'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
      if (base_queue.size() != 0 && base_queue[0].cycle == cycle + 1) begin
        attr_base <= base_queue.pop_front().base;
      end
      attr_valid <= 1'b0;
      if (drive_en && !phase_q && $urandom_range(0, 3) != 0) begin
        item.in = gen_attr();
        item.base = $bits(item.base)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
        item.cycle = cycle + 1;
        attr_valid <= 1'b1;
        attr_in <= item.in;
        attr_queue.push_back(item);
        item.cycle = cycle + 1 + AttrLatency;
        base_queue.push_back(item);
      end
    end
  end

  //--------------------------------------------------------------------------

  initial begin
    void'($urandom(Seed));
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    // Reset in mid-traffic drops every hit in flight, and traffic resumes at once.
    repeat (NumCycles / 2) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    resets_done++;
    repeat (NumCycles / 2) @(posedge clk);
    drive_en <= 1'b0;
    repeat (PosLatency + 4) @(posedge clk);

    $display("two_diff: %0d vectors", td_checked);
    $display("sop8/sop3/sop2: %0d/%0d/%0d vectors, exact rounding required outside the wide cases",
             sop_checked[0], sop_checked[1], sop_checked[2]);
    $display(
        "  wide exponent cases: %0d/%0d/%0d, not nearest %0d/%0d/%0d, worst %.3f/%.3f/%.3f ulp",
        sop_loose[0], sop_loose[1], sop_loose[2], sop_not_nearest[0], sop_not_nearest[1],
        sop_not_nearest[2], sop_worst_loose[0], sop_worst_loose[1], sop_worst_loose[2]);
    $display("sop4 with powers of two: %0d vectors, wide %0d, not nearest %0d, worst %.3f ulp",
             sop_checked[3], sop_loose[3], sop_not_nearest[3], sop_worst_loose[3]);
    $display("mul: %0d vectors at %0d cycles, %0d at %0d cycles, exact rounding required",
             sop_checked[4], SopLat, sop_checked[5], MulShortLat);
    $display("position: %0d hits, %0d with |n.d| < 2^-10", pos_checked, pos_grazing);
    $display("  c worst %.4f ulp, %0d components not nearest", worst_cross, cross_not_nearest);
    $display("  thin triangle c_z = %e (x 2^26 = %f), %.4f ulp from exact", thin_cz,
             thin_cz * ($pow(2.0, 26)), thin_cz_err);
    $display("  deep thin triangle c_z compared with its nearest value in %0d hits",
             deep_thin_checked);
    $display("  c.c worst %.4f ulp (from rounded c), %.4f ulp (from exact c)", worst_cc,
             worst_cc_exact);
    $display("  c.d worst %.4f ulp (from rounded c), %.4f ulp (from exact c, |n.d| >= 2^-10)",
             worst_cd, worst_cd_exact);
    $display("  d.d worst %.4f ulp", worst_dd);
    $display("  w_hit worst %.4f ulp, %0d not nearest", worst_whit, whit_not_nearest);
    $display("  log2 worst |w| %e, c.c %e, |c.d| %e, d.d %e", worst_log_w, worst_log_cc,
             worst_log_cd, worst_log_dd);
    $display("attribute: %0d hits, %0d record errors, %0d zero A_uv", attr_checked,
             attr_errors_seen, attr_zero_seen);
    $display("  A_uv worst %.4f ulp, %0d not nearest", worst_auv, auv_not_nearest);
    $display("  log2 worst |A_uv| %e, W*H %e", worst_log_auv, worst_log_wh);
    if (pos_queue.size() != 0 || pos_ok_queue.size() != 0 || attr_queue.size() != 0) begin
      fail("results missing at the end");
    end
    if (thin_cz_err < 0.0 || thin_cz_err > 1.0) fail("thin triangle not checked or off");
    if (deep_thin_checked == 0) fail("deep thin triangle not checked");
    if (resets_done != 1) fail("reset under traffic not run");
    if (td_checked == 0 || pos_checked == 0 || attr_checked == 0) fail("nothing checked");
    if (sop_checked[3] == 0 || sop_checked[4] == 0 || sop_checked[5] == 0) begin
      fail("operator variants not checked");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
