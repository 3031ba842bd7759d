// Self-test of the reference model on hand-computed hits
package krl_ref_model_test_pkg;
  import krl_pkg::*;

  `include "krl_ref_model.sv"
  `include "krl_accuracy.sv"
  `include "krl_cases.sv"
endpackage

module krl_ref_model_tb;
  import krl_pkg::*;
  import krl_ref_model_test_pkg::*;

  localparam int NumRandomTriangles = 4000;

  krl_ref_model model;
  krl_ref_model full;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR: %s", what);
    end
  endfunction

  function automatic real log2(real value);
    return $ln(value) / $ln(2.0);
  endfunction

  function automatic real pow2(int exponent);
    return $bitstoreal({1'b0, 11'(exponent + 1023), 52'h0});
  endfunction

  function automatic krl_lod_t lod_code(real value);
    return krl_lod_t'($rtoi($floor(value * 256.0 + 0.5)));
  endfunction

  function automatic krl_lod_regs_t default_regs();
    return
    '{
        lod_bias: LodBiasReset,
        lod_min: LodMinReset,
        lod_max: LodMaxReset,
        nd_clamp: NdClampReset
    }
    ;
  endfunction

  function automatic void blank(output krl_hit_req_t req, output logic [31:0] rec_words[16],
                                output logic [31:0] desc_words[8]);
    req = '0;
    req.secondary = 1'b1;
    foreach (rec_words[i]) rec_words[i] = '0;
    foreach (desc_words[i]) desc_words[i] = '0;
  endfunction

  function automatic void load(string wanted, output krl_hit_req_t req,
                               output logic [31:0] rec_words[16],
                               output logic [31:0] desc_words[8]);
    string case_name;
    for (int index = 0; index < krl_cases::count(); index++) begin
      krl_cases::fill(index, case_name, req, rec_words, desc_words);
      if (case_name == wanted) return;
    end
    $fatal(1, "no case %s", wanted);
  endfunction

  // λ of a hit whose exact value is known in closed form
  function automatic void expect_lod(string label, krl_hit_req_t req, logic [31:0] rec_words[16],
                                     logic [31:0] desc_words[8], krl_lod_regs_t regs,
                                     real closed_form);
    krl_hit_rsp_t rsp;
    real difference;
    rsp = model.predict(req, rec_words, desc_words, 1'b0, 1'b0, regs);
    difference = model.last_lod_exact - closed_form;
    check(rsp.status == KrlStOk, $sformatf("%s: status 0x%h", label, rsp.status));
    check(model.last_lod_valid, $sformatf("%s: last_lod_valid low", label));
    check(difference < 1.0e-9 && difference > -1.0e-9, $sformatf(
          "%s: exact %.12f, closed form %.12f", label, model.last_lod_exact, closed_form));
    check(rsp.lod == lod_code(closed_form) && rsp.lod_minor == rsp.lod, $sformatf(
          "%s: lod 0x%h, closed form %.6f", label, rsp.lod, closed_form));
  endfunction

  // Right triangle with legs a and b on the plane normal to one axis, UV legs s and r
  task automatic right_triangle(int normal_axis, real a, real b, real s, real r, real w, real tilt,
                                int width, int height, real bias);
    krl_hit_req_t req;
    logic [31:0] rec_words[16];
    logic [31:0] desc_words[8];
    krl_lod_regs_t regs;
    real origin[3];
    int first, second;
    real   closed_form;
    string label;
    blank(req, rec_words, desc_words);
    first  = (normal_axis + 1) % 3;
    second = (normal_axis + 2) % 3;
    origin = '{0.5, -0.25, 3.0};
    for (int vertex = 0; vertex < 3; vertex++)
      for (int axis = 0; axis < 3; axis++) req.pos[vertex][axis] = krl_cases::f32(origin[axis]);
    req.pos[1][first] = krl_cases::f32(origin[first] + a);
    req.pos[2][second] = krl_cases::f32(origin[second] + b);
    req.dir[normal_axis] = krl_cases::f32(-1.0);
    req.dir[first] = krl_cases::f32(tilt);
    req.w = krl_cases::f32(w);
    req.gamma = krl_cases::f32(0.0);
    req.t = krl_cases::f32(1.0);
    rec_words[0] = krl_cases::f32(0.25);
    rec_words[1] = krl_cases::f32(0.5);
    rec_words[2] = krl_cases::f32(0.25 + s);
    rec_words[3] = krl_cases::f32(0.5);
    rec_words[4] = krl_cases::f32(0.25);
    rec_words[5] = krl_cases::f32(0.5 + r);
    desc_words[0] = {16'(height - 1), 16'(width - 1)};
    regs = default_regs();
    regs.lod_bias = lod_code(bias);
    closed_form = log2(w) + log2(s * r) / 2.0 - log2(a * b) / 2.0 + log2(1.0 + tilt * tilt) / 2.0 +
        log2(real'(width) * real'(height)) / 2.0 + bias;
    label = $sformatf("right triangle axis %0d legs %g %g uv %g %g w %g tilt %g", normal_axis, a, b,
                      s, r, w, tilt);
    expect_lod(label, req, rec_words, desc_words, regs, closed_form);
  endtask

  // Dyadic value m * 2^e with an 8-bit mantissa
  function automatic real dyadic(int low_exponent, int high_exponent);
    int mantissa;
    int exponent;
    mantissa = 128 + $urandom_range(127);
    exponent = low_exponent + $urandom_range(high_exponent - low_exponent);
    return real'(mantissa) * pow2(exponent - 7);
  endfunction

  task automatic test_right_triangles();
    int axis;
    real a, b, u, v, w, tilt, bias;
    right_triangle(2, 1.0, 1.0, 1.0, 1.0, 1.0, 0.0, 1, 1, 0.0);
    right_triangle(2, 2.0, 0.5, 1.0, 1.0, pow2(-12), 0.0, 1, 1, 0.0);
    right_triangle(2, 0.75, 3.0, 0.5, 0.25, 0.375, 0.0, 1, 1, 0.0);
    right_triangle(0, pow2(-8), 1.0, 1.0, 1.0, pow2(-6), 0.0, 1, 1, 0.0);
    right_triangle(1, 1.0, pow2(-20), 0.125, 1.0, pow2(-20), 0.0, 1, 1, -1.5);
    right_triangle(2, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1, 1, 0.0);
    right_triangle(0, 1.0, 1.0, 1.0, 1.0, 1.0, 3.0, 1024, 512, 0.25);
    right_triangle(1, 3.0, 5.0, 0.75, 0.625, 10.0, 0.0, 65536, 1, 2.0);
    for (int i = 0; i < NumRandomTriangles; i++) begin
      axis = $urandom_range(2);
      a = dyadic(-12, 8);
      b = dyadic(-12, 8);
      u = dyadic(-10, -1);
      v = dyadic(-10, -1);
      w = dyadic(-16, 6);
      tilt = i % 4 == 0 ? 0.0 : dyadic(-4, 4);
      bias = real'($signed(9'($urandom))) / 64.0;
      right_triangle(axis, a, b, u, v, w, tilt, 1 + $urandom_range(4095), 1 + $urandom_range(4095),
                     bias);
    end
  endtask

  // Directed cases with λ known in closed form
  task automatic test_closed_form_cases();
    krl_hit_req_t req;
    logic [31:0] rec_words[16];
    logic [31:0] desc_words[8];
    string case_name;
    real base_w, base_uv, base_wh, h, geometry, graze, closed_form;
    string clamped[3] = '{"grazing_past_clamp", "grazing_below_clamp", "ray_in_plane"};
    string focus  [2] = '{"cone_before_focus", "cone_past_focus"};
    base_w  = log2(15.0) - 10.0;
    base_uv = log2(0.421875) / 2.0;
    base_wh = 8.5;

    // Cross product 6.5 * 2^-26 + 3 * 2^-49, where FP32 edges give 4 * 2^-26
    load("thin_triangle", req, rec_words, desc_words);
    closed_form = -12.0 - (log2(6.5 + 3.0 * pow2(-23)) - 26.0) / 2.0;
    expect_lod("thin_triangle", req, rec_words, desc_words, default_regs(), closed_form);
    check(model.predict(req, rec_words, desc_words, 0, 0, default_regs()).lod == -14'sd90,
          "thin_triangle: lod is not -90/256");

    for (int k = 8; k <= 24; k += 8) begin
      h = pow2(-k);
      case_name = $sformatf("sliver_axis_aspect_2e%0d", k);
      load(case_name, req, rec_words, desc_words);
      closed_form = base_w - log2(h) / 2.0 + base_wh;
      expect_lod(case_name, req, rec_words, desc_words, default_regs(), closed_form);
      case_name = $sformatf("sliver_diagonal_aspect_2e%0d", k);
      load(case_name, req, rec_words, desc_words);
      closed_form = base_w + 0.5 + base_uv - log2(2.0 * h * h) / 4.0 + base_wh;
      expect_lod(case_name, req, rec_words, desc_words, default_regs(), closed_form);
    end

    graze = log2(1.0 + 1023.99945068359375 ** 2) / 2.0;
    check(graze < 10.0, "grazing_at_clamp is past the clamp");
    load("grazing_at_clamp", req, rec_words, desc_words);
    expect_lod("grazing_at_clamp", req, rec_words, desc_words, default_regs(),
               base_w + graze + base_wh);
    check(log2(1.0 + 1023.99951171875 ** 2) / 2.0 > 10.0, "grazing_past_clamp is not past");
    foreach (clamped[i]) begin
      load(clamped[i], req, rec_words, desc_words);
      expect_lod(clamped[i], req, rec_words, desc_words, default_regs(), base_w + 10.0 + base_wh);
    end

    // Generic triangle: c = (-1, 0.4375, 2.8125) and c.d = -3.046875
    geometry = -(log2(3.046875) - log2(9.1015625) / 2.0 - log2(1.078125) / 2.0) + base_uv -
        log2(9.1015625) / 4.0 + base_wh;
    load("generic", req, rec_words, desc_words);
    expect_lod("generic", req, rec_words, desc_words, default_regs(), base_w + geometry);
    foreach (focus[i]) begin
      load(focus[i], req, rec_words, desc_words);
      expect_lod(focus[i], req, rec_words, desc_words, default_regs(), -2.0 + geometry);
    end
  endtask

  // Status and special values of every directed case
  task automatic test_cases();
    krl_hit_req_t req;
    logic [31:0] rec_words[16];
    logic [31:0] desc_words[8];
    krl_hit_rsp_t rsp;
    krl_lod_regs_t regs;
    string case_name;
    krl_status_e status;
    bit names[string];
    regs = default_regs();
    for (int index = 0; index < krl_cases::count(); index++) begin
      krl_cases::fill(index, case_name, req, rec_words, desc_words);
      status = krl_cases::intended_status(index);
      check(!names.exists(case_name), $sformatf("case name %s repeated", case_name));
      names[case_name] = 1;
      rsp = model.predict(req, rec_words, desc_words, 1'b0, 1'b0, regs);
      check(rsp.status == status, $sformatf(
            "%s: status 0x%h, built for 0x%h", case_name, rsp.status, status));
      check(rsp.warp == req.warp && rsp.lane == req.lane, $sformatf("%s: warp or lane", case_name));
      check(rsp.lod_minor == rsp.lod && rsp.axis_u == 0 && rsp.axis_v == 0, $sformatf(
            "%s: lod_minor or axis", case_name));
      check(model.compare(rsp, rsp) == "", $sformatf("%s: compare with itself", case_name));
      if (status_is_error(status)) begin
        check(rsp.lod == regs.lod_max && rsp.w_out == 0 && rsp.gamma_out == 0, $sformatf(
              "%s: error outputs", case_name));
      end else if (req.secondary) begin
        check(rsp.gamma_out == (req.gamma[30:23] == 0 ? {req.gamma[31], 31'h0} : req.gamma),
              $sformatf("%s: gamma_out 0x%h", case_name, rsp.gamma_out));
      end else begin
        check(rsp.w_out == 0 && rsp.gamma_out == 0, $sformatf("%s: primary cone", case_name));
      end
      if (status == KrlStWorldDegen)
        check(rsp.lod == regs.lod_max, $sformatf("%s: lod 0x%h", case_name, rsp.lod));
      if (status == KrlStUvDegen)
        check(rsp.lod == regs.lod_min, $sformatf("%s: lod 0x%h", case_name, rsp.lod));

      // Fetch and descriptor errors rank below the screening errors only
      rsp = model.predict(req, rec_words, desc_words, 1'b1, 1'b1, regs);
      check(
          rsp.status == (status inside {KrlStErrNan, KrlStErrInf, KrlStErrZeroDir} ?
                status : KrlStErrFetch),
          $sformatf("%s: fetch error status", case_name));
      rsp = model.predict(req, rec_words, desc_words, 1'b0, 1'b1, regs);
      check(
          rsp.status == (status inside {KrlStErrNan, KrlStErrInf, KrlStErrZeroDir} ?
                status : KrlStErrDesc),
          $sformatf("%s: descriptor error status", case_name));
    end
  endtask

  function automatic krl_hit_rsp_t case_response(string wanted, krl_lod_regs_t regs);
    krl_hit_req_t req;
    logic [31:0] rec_words[16];
    logic [31:0] desc_words[8];
    load(wanted, req, rec_words, desc_words);
    return model.predict(req, rec_words, desc_words, 0, 0, regs);
  endfunction

  task automatic test_special_values();
    krl_hit_rsp_t  rsp;
    krl_lod_regs_t regs;
    regs = default_regs();

    rsp  = case_response("cone_at_focus", regs);
    check(rsp.lod == regs.lod_min && rsp.w_out == 32'h0 && !model.last_lod_valid,
          "cone_at_focus: lod or w_out");
    rsp = case_response("cone_at_focus_negative_zero", regs);
    check(rsp.lod == regs.lod_min && rsp.w_out == 32'h0 && rsp.gamma_out == 32'h8000_0000,
          "cone_at_focus_negative_zero: lod or cone");
    rsp = case_response("w_hit_denormal", regs);
    check(rsp.lod == regs.lod_min && rsp.w_out == 32'h0, "w_hit_denormal: lod or w_out");
    rsp = case_response("cone_past_focus", regs);
    check(rsp.w_out == 32'hbe80_0000, $sformatf("cone_past_focus: w_out 0x%h", rsp.w_out));
    check(case_response("cone_before_focus", regs).lod == rsp.lod,
          "past focus differs from before");
    rsp = case_response("lod_saturate_high", regs);
    check(rsp.lod == 14'sh1fff && model.last_lod_exact > 45.9, "lod_saturate_high");
    rsp = case_response("lod_saturate_low", regs);
    check(rsp.lod == 14'sh2000 && model.last_lod_exact < -49.9, "lod_saturate_low");
    rsp = case_response("world_area_below_fp32", regs);
    check(rsp.status == KrlStWorldDegen && rsp.lod == 14'sh1fff, "world_area_below_fp32");

    // LOD_MIN above LOD_MAX
    regs.lod_min = 14'sh0500;
    regs.lod_max = 14'sh0200;
    check(case_response("generic", regs).lod == 14'sh0200, "crossed clamps, ok");
    check(case_response("uv_collinear", regs).lod == 14'sh0200, "crossed clamps, uv degenerate");
    check(case_response("world_collinear", regs).lod == 14'sh0200,
          "crossed clamps, world degenerate");
    check(case_response("cone_at_focus", regs).lod == 14'sh0200, "crossed clamps, focus");
    check(case_response("nan_w", regs).lod == 14'sh0200, "crossed clamps, error");

    // Ordinary clamps and bias
    regs = default_regs();
    regs.lod_min = 14'sh0100;
    check(case_response("cone_at_focus", regs).lod == 14'sh0100, "lod_min, focus");
    check(case_response("uv_repeated", regs).lod == 14'sh0100, "lod_min, uv degenerate");
    regs.lod_max = 14'sh0180;
    check(case_response("lod_saturate_high", regs).lod == 14'sh0180, "lod_max, saturated");
    check(case_response("lod_saturate_low", regs).lod == 14'sh0100, "lod_min, saturated");

    // A looser n.d clamp moves the grazing hit
    regs = default_regs();
    regs.nd_clamp = 14'sh3e00;
    void'(case_response("grazing_at_clamp", regs));
    check(model.last_lod_exact - (log2(15.0
          ) - 10.0 + 2.0 + 8.5) < 1.0e-9 && model.last_lod_exact - (log2(15.0
          ) - 10.0 + 2.0 + 8.5) > -1.0e-9, "nd_clamp -2, grazing");
  endtask

  // Outgoing width rounding
  task automatic w_out_case(logic [31:0] w, logic [31:0] gamma, logic [31:0] t,
                            logic [31:0] expected, string label);
    krl_hit_req_t req;
    logic [31:0] rec_words[16];
    logic [31:0] desc_words[8];
    krl_hit_rsp_t rsp;
    string case_name;
    krl_cases::fill(0, case_name, req, rec_words, desc_words);
    req.w = w;
    req.gamma = gamma;
    req.t = t;
    rsp = model.predict(req, rec_words, desc_words, 0, 0, default_regs());
    check(rsp.w_out == expected, $sformatf(
          "w_out %s: 0x%h, expected 0x%h", label, rsp.w_out, expected));
  endtask

  task automatic test_w_out();
    w_out_case(32'h3f80_0000, 32'h3380_0000, 32'h3f80_0000, 32'h3f80_0000, "tie to even, down");
    w_out_case(32'h3f80_0001, 32'h3380_0000, 32'h3f80_0000, 32'h3f80_0002, "tie to even, up");
    w_out_case(32'h3f80_0000, 32'h3380_0000, 32'h3fc0_0000, 32'h3f80_0001, "above the tie");
    // The float64 sum lands on an FP32 tie, but the exact sum is below it.
    w_out_case(32'h3f80_0001, krl_cases::f32(1.0 - pow2(-15)), krl_cases::f32(
               pow2(-24) * (1.0 + pow2(-15))), 32'h3f80_0001, "below a float64 tie");
    w_out_case(krl_cases::f32(1.5 * pow2(-126)), 32'hbf80_0000, krl_cases::f32(pow2(-126)),
               32'h0000_0000, "denormal result");
    w_out_case(krl_cases::f32(-1.5 * pow2(-126)), 32'h3f80_0000, krl_cases::f32(pow2(-126)),
               32'h8000_0000, "negative denormal result");
    w_out_case(krl_cases::f32(1.5 * pow2(127)), krl_cases::f32(pow2(127)), 32'h3f80_0000,
               32'h7f80_0000, "overflow");
    w_out_case(32'h0000_0003, krl_cases::f32(0.75), krl_cases::f32(-2.0), 32'hbfc0_0000,
               "flushed w");
    w_out_case(krl_cases::f32(-2.0), 32'h3f80_0000, krl_cases::f32(1.0 - pow2(-23)), 32'hbf80_0001,
               "cancellation");
    w_out_case(krl_cases::f32(-2.0), 32'h3f80_0000, krl_cases::f32(1.0 - pow2(-24)), 32'hbf80_0000,
               "tie after cancellation");
  endtask

  // compare() tolerances
  task automatic test_compare();
    krl_hit_rsp_t expected, seen;
    krl_hit_req_t req;
    logic [31:0] rec_words[16];
    logic [31:0] desc_words[8];
    string case_name;
    krl_cases::fill(0, case_name, req, rec_words, desc_words);
    expected = model.predict(req, rec_words, desc_words, 0, 0, default_regs());
    check(expected.status == KrlStOk && expected.w_out != 0, "generic case for compare");

    seen = expected;
    seen.lod = expected.lod + 16;
    seen.lod_minor = seen.lod;
    check(model.compare(expected, seen) == "", "lod +1/16 rejected");
    seen.lod = expected.lod - 17;
    seen.lod_minor = seen.lod;
    check(model.compare(expected, seen) != "", "lod -17/256 accepted");
    seen = expected;
    seen.lod_minor = expected.lod + 1;
    check(model.compare(expected, seen) != "", "lod_minor apart from lod accepted");
    seen = expected;
    seen.w_out = expected.w_out + 1;
    check(model.compare(expected, seen) == "", "w_out +1 ulp rejected");
    seen.w_out = expected.w_out - 2;
    check(model.compare(expected, seen) != "", "w_out -2 ulp accepted");
    seen = expected;
    seen.gamma_out[0] ^= 1'b1;
    check(model.compare(expected, seen) != "", "gamma_out off by one accepted");
    seen = expected;
    seen.status = KrlStUvDegen;
    check(model.compare(expected, seen) != "", "status mismatch accepted");
    seen = expected;
    seen.lane++;
    check(model.compare(expected, seen) != "", "lane mismatch accepted");
    seen = expected;
    seen.axis_v = 16'h1;
    check(model.compare(expected, seen) != "", "axis mismatch accepted");

    expected.status = KrlStUvDegen;
    seen = expected;
    seen.lod = expected.lod + 1;
    seen.lod_minor = seen.lod;
    check(model.compare(expected, seen) != "", "inexact lod accepted on a degenerate hit");

    expected.w_out = 32'h0;
    seen = expected;
    seen.w_out = 32'h8000_0000;
    check(model.compare(expected, seen) != "", "-0 accepted for +0");
    seen.w_out = 32'h0000_0001;
    check(model.compare(expected, seen) != "", "denormal accepted for +0");
    expected.w_out = 32'h0080_0000;
    seen.w_out = 32'h0;
    check(model.compare(expected, seen) == "", "flushed smallest normal rejected");
  endtask

  // Pass and fail rules of the accuracy statistics
  task automatic test_accuracy();
    krl_accuracy  accuracy;
    krl_hit_req_t req;
    krl_hit_rsp_t expected, seen;
    req = '0;
    expected = '0;
    expected.status = KrlStOk;
    expected.lod = 14'sh0100;
    seen = expected;

    accuracy = new();
    check(!accuracy.report(), "empty statistics pass");

    accuracy = new();
    for (int i = 0; i < 9999; i++) accuracy.record(req, expected, seen, 1.0 + 1.0 / 128.0);
    seen.lod = 14'sh0108;
    accuracy.record(req, expected, seen, 1.0);
    seen.lod = 14'sh0100;
    expected.status = KrlStErrNan;
    accuracy.record(req, expected, seen, 0.0);
    check(accuracy.checked == 10000 && accuracy.fine == 9999 && accuracy.skipped == 1,
          "accuracy counts");
    check(accuracy.report(), "one miss in 10000 within 1/16 fails");

    expected.status = KrlStOk;
    seen.lod = 14'sh0111;
    accuracy.record(req, expected, seen, 1.0);
    check(!accuracy.report(), "a miss beyond 1/16 passes");

    accuracy = new();
    seen.lod = 14'sh1fff;
    accuracy.record(req, expected, seen, 40.0);
    seen.lod = 14'sh2000;
    accuracy.record(req, expected, seen, $bitstoreal(64'hfff0_0000_0000_0000));
    check(accuracy.fine == 2, "saturated targets");
  endtask

  function automatic krl_hit_rsp_t full_response(string wanted, krl_lod_regs_t regs);
    krl_hit_req_t req;
    logic [31:0] rec_words[16];
    logic [31:0] desc_words[8];
    load(wanted, req, rec_words, desc_words);
    return full.predict(req, rec_words, desc_words, 0, 0, regs);
  endfunction

  function automatic bit near(real a, real b, real tolerance);
    return a - b <= tolerance && b - a <= tolerance;
  endfunction

  // Curvature on spheres and flat mirrors
  task automatic test_curvature();
    krl_hit_req_t req;
    logic [31:0] rec_words[16];
    logic [31:0] desc_words[8];
    krl_hit_rsp_t rsp;
    real normal[3], center[3], radius, sign;

    rsp = full_response("sphere_convex", default_regs());
    check(full.last_kappa == 0.5, $sformatf("sphere_convex: kappa %g", full.last_kappa));
    check(rsp.gamma_out == krl_cases::f32(0.083984375), $sformatf(
          "sphere_convex: gamma_out 0x%h", rsp.gamma_out));
    rsp = full_response("sphere_concave_focus", default_regs());
    check(full.last_kappa == -0.5, $sformatf("sphere_concave_focus: kappa %g", full.last_kappa));
    check(rsp.w_out == krl_cases::f32(0.0703125) && rsp.gamma_out == krl_cases::f32(-0.06640625),
          $sformatf("sphere_concave_focus: cone 0x%h 0x%h", rsp.w_out, rsp.gamma_out));
    rsp = full_response("sphere_past_focus", default_regs());
    check(full.last_kappa == -0.5, $sformatf("sphere_past_focus: kappa %g", full.last_kappa));
    check(rsp.w_out == krl_cases::f32(-0.0625) && rsp.gamma_out == krl_cases::f32(-0.00390625),
          $sformatf("sphere_past_focus: cone 0x%h 0x%h", rsp.w_out, rsp.gamma_out));

    // Octants of spheres away from the origin, hit from outside and inside
    for (int i = 0; i < 200; i++) begin
      krl_cases::fill(0, case_name_scratch, req, rec_words, desc_words);
      radius = pow2($urandom_range(6) - 3);
      for (int axis = 0; axis < 3; axis++) center[axis] = real'($signed(8'($urandom))) / 16.0;
      sign = i % 2 == 0 ? 1.0 : -1.0;
      for (int vertex = 0; vertex < 3; vertex++) begin
        for (int axis = 0; axis < 3; axis++)
        req.pos[vertex][axis] =
            krl_cases::f32(center[axis] + (axis == vertex ? sign * radius : 0.0));
        rec_words[6+vertex] = krl_cases::oct_encode(
            vertex == 0 ? sign : 0.0, vertex == 1 ? sign : 0.0, vertex == 2 ? sign : 0.0);
      end
      // Outward normals are sign·(1, 1, 1), so d = that direction hits the inside.
      for (int axis = 0; axis < 3; axis++) req.dir[axis] = krl_cases::f32(i % 4 < 2 ? sign : -sign);
      void'(full.predict(req, rec_words, desc_words, 0, 0, default_regs()));
      check(full.last_kappa == (i % 4 < 2 ? -1.0 : 1.0) / radius, $sformatf(
            "sphere radius %g: kappa %g", radius, full.last_kappa));
    end

    // Equal normals give γ exactly, far from the origin and from either side
    rsp = full_response("flat_mirror_far_front", default_regs());
    check(rsp.gamma_out == krl_cases::f32(pow2(-9)), $sformatf(
          "flat_mirror_far_front: gamma_out 0x%h", rsp.gamma_out));
    rsp = full_response("flat_mirror_far_back", default_regs());
    check(rsp.gamma_out == krl_cases::f32(-pow2(-9)), $sformatf(
          "flat_mirror_far_back: gamma_out 0x%h", rsp.gamma_out));
    krl_ref_model::oct_decode(krl_cases::oct_encode(1.0, -1.0, 0.0), normal);
    check(near(normal[0], $sqrt(0.5), pow2(-15)) && near(normal[1], -$sqrt(0.5), pow2(-15)) && near(
          normal[2], 0.0, pow2(-15)), "oct_encode (1, -1, 0)");

    // Every vertex at one point: D = 0, κ = 0, no footprint shape
    rsp = full_response("world_single_point", default_regs());
    check(rsp.status == KrlStWorldDegen && rsp.gamma_out == krl_cases::f32(pow2(-8)
          ) && rsp.lod_minor == rsp.lod && rsp.axis_u == 16'h4000 && rsp.axis_v == 0, $sformatf(
          "world_single_point: %p", rsp));

    // Round trips of the encoder stay within a code of the normal
    for (int i = 0; i < 2000; i++) begin
      real n[3], length;
      do begin
        for (int axis = 0; axis < 3; axis++) n[axis] = real'($signed($urandom)) / 2147483648.0;
        length = $sqrt(n[0] * n[0] + n[1] * n[1] + n[2] * n[2]);
      end while (length < 0.01 || length > 1.0);
      krl_ref_model::oct_decode(krl_cases::oct_encode(n[0], n[1], n[2]), normal);
      check((normal[0] * n[0] + normal[1] * n[1] + normal[2] * n[2]) / length > 1.0 - pow2(-26),
            $sformatf("oct_encode (%g, %g, %g)", n[0], n[1], n[2]));
    end
  endtask

  string case_name_scratch;

  // λ_minor from the unclamped sum
  task automatic test_minor();
    krl_hit_rsp_t rsp;
    krl_lod_regs_t regs;
    real base;
    base = log2(15.0) - 1.5;
    regs = default_regs();
    rsp  = full_response("minor_ratio_small", regs);
    check(near(full.last_lod_minor_exact, base, 1.0e-9) && rsp.lod_minor == lod_code(base),
          $sformatf("minor_ratio_small: %.9f", full.last_lod_minor_exact));
    rsp = full_response("minor_ratio_inside", regs);
    check(near(full.last_lod_minor_exact, base, 1.0e-9) && rsp.lod_minor == lod_code(base),
          $sformatf("minor_ratio_inside: %.9f", full.last_lod_minor_exact));
    check(full.last_lod_exact - base > 3.99999 && full.last_lod_exact - base < 4.0,
          "minor_ratio_inside: not just inside 16:1");
    rsp = full_response("minor_ratio_beyond", regs);
    check(near(full.last_lod_minor_exact, full.last_lod_exact - 4.0, 1.0e-12
          ) && full.last_lod_exact - base > 4.0, "minor_ratio_beyond");
    rsp = full_response("minor_ratio_far_beyond", regs);
    check(near(full.last_lod_minor_exact, base + log2(4097.0) / 2.0 - 4.0, 1.0e-9), $sformatf(
          "minor_ratio_far_beyond: %.9f", full.last_lod_minor_exact));
    rsp = full_response("grazing_below_clamp", regs);
    check(near(full.last_lod_minor_exact, base + 10.0 - 4.0, 1.0e-9),
          "grazing_below_clamp: lod_minor at the n.d clamp");
    rsp = full_response("minor_saturate_high", regs);
    check(rsp.lod == 14'sh1fff && rsp.lod_minor == 14'sh1fff, "minor_saturate_high");
    rsp = full_response("minor_saturate_low", regs);
    check(rsp.lod == lod_code(full.last_lod_exact
          ) && full.last_lod_exact > -30.0 && rsp.lod_minor == 14'sh2000, $sformatf(
          "minor_saturate_low: %p", rsp));
    regs.lod_min = 14'sh02c0;
    rsp = full_response("minor_ratio_small", regs);
    check(rsp.lod_minor == 14'sh02c0 && rsp.lod == lod_code(base + 0.5), "lod_minor at LOD_MIN");

    // A positive n.d clamp lifts λ_minor above λ.
    regs = default_regs();
    regs.nd_clamp = 14'sh0100;
    rsp = full_response("minor_ratio_small", regs);
    check(near(full.last_lod_minor_exact, full.last_lod_exact + 1.0, 1.0e-12), "nd_clamp +1");

    // Errors and degenerate footprints
    rsp = full_response("nan_w", default_regs());
    check(rsp.lod_minor == 14'sh1fff && rsp.axis_u == 0 && rsp.axis_v == 0, "error footprint");
    rsp = full_response("uv_collinear", default_regs());
    check(rsp.lod_minor == rsp.lod && rsp.axis_u == 16'h4000 && rsp.axis_v == 0,
          "uv degenerate footprint");
    rsp = full_response("cone_at_focus", default_regs());
    check(rsp.lod_minor == rsp.lod && rsp.lod == 14'sh2000, "focus footprint");
  endtask

  // Major axis against the B1, B2 formula
  task automatic test_axis();
    krl_hit_req_t req;
    logic [31:0] rec_words[16];
    logic [31:0] desc_words[8];
    krl_hit_rsp_t rsp;
    real e1[3], e2[3], d[3], uv[6], de1, de2, e11, e12, e22, b1, b2, au, av, length;

    rsp = full_response("axis_straight_on", default_regs());
    check(rsp.status == KrlStOk && rsp.axis_u == 16'h4000 && rsp.axis_v == 0, $sformatf(
          "axis_straight_on: 0x%h 0x%h", rsp.axis_u, rsp.axis_v));
    rsp = full_response("axis_diagonal", default_regs());
    check(rsp.axis_u == 16'd11585 && rsp.axis_v == 16'd11585, $sformatf(
          "axis_diagonal: 0x%h 0x%h", rsp.axis_u, rsp.axis_v));
    load("axis_diagonal", req, rec_words, desc_words);
    rec_words[2] = krl_cases::f32(0.0);
    rec_words[3] = krl_cases::f32(-0.5);
    rec_words[4] = krl_cases::f32(2.0);
    rec_words[5] = krl_cases::f32(0.0);
    req.dir[1] = krl_cases::f32(0.0);
    rsp = full.predict(req, rec_words, desc_words, 0, 0, default_regs());
    check(rsp.axis_u == 0 && rsp.axis_v == 16'hc000, $sformatf(
          "axis of a rotated map: 0x%h 0x%h", rsp.axis_u, rsp.axis_v));

    // Well-conditioned random hits, where the plain formula is accurate
    for (int i = 0; i < 2000; i++) begin
      krl_cases::fill(0, case_name_scratch, req, rec_words, desc_words);
      for (int vertex = 0; vertex < 3; vertex++)
      for (int axis = 0; axis < 3; axis++)
      req.pos[vertex][axis] = krl_cases::f32(dyadic(-4, 2) * (coin_flip() ? 1.0 : -1.0));
      for (int axis = 0; axis < 3; axis++)
      req.dir[axis] = krl_cases::f32(dyadic(-4, 2) * (coin_flip() ? 1.0 : -1.0));
      for (int k = 0; k < 6; k++) rec_words[k] = krl_cases::f32(dyadic(-6, 0));
      rsp = full.predict(req, rec_words, desc_words, 0, 0, default_regs());
      for (int axis = 0; axis < 3; axis++) begin
        e1[axis] = krl_ref_model::to_real(req.pos[1][axis]) -
            krl_ref_model::to_real(req.pos[0][axis]);
        e2[axis] = krl_ref_model::to_real(req.pos[2][axis]) -
            krl_ref_model::to_real(req.pos[0][axis]);
        d[axis] = krl_ref_model::to_real(req.dir[axis]);
      end
      for (int k = 0; k < 6; k++) uv[k] = krl_ref_model::to_real(rec_words[k]);
      de1 = d[0] * e1[0] + d[1] * e1[1] + d[2] * e1[2];
      de2 = d[0] * e2[0] + d[1] * e2[1] + d[2] * e2[2];
      e11 = e1[0] * e1[0] + e1[1] * e1[1] + e1[2] * e1[2];
      e12 = e1[0] * e2[0] + e1[1] * e2[1] + e1[2] * e2[2];
      e22 = e2[0] * e2[0] + e2[1] * e2[1] + e2[2] * e2[2];
      b1 = de1 * e22 - de2 * e12;
      b2 = de2 * e11 - de1 * e12;
      au = (uv[2] - uv[0]) * b1 + (uv[4] - uv[0]) * b2;
      av = (uv[3] - uv[1]) * b1 + (uv[5] - uv[1]) * b2;
      length = $sqrt(au * au + av * av);
      if (rsp.status != KrlStOk || length < 1.0e-6 * (e11 + e22) * (e11 + e22)) continue;
      check(near(full.last_axis[0], au / length, 1.0e-6) && near(
            full.last_axis[1], av / length, 1.0e-6), $sformatf(
            "axis (%g, %g), formula (%g, %g)",
            full.last_axis[0],
            full.last_axis[1],
            au / length,
            av / length
            ));
    end
  endtask

  function automatic bit coin_flip();
    return $urandom_range(1) != 0;
  endfunction

  // compare() with both features
  task automatic test_compare_features();
    krl_hit_rsp_t expected, seen;
    real bound;
    int  code;

    expected = full_response("sphere_convex", default_regs());
    seen = expected;
    check(full.compare(expected, seen) == "", "sphere_convex with itself");
    seen.gamma_out = expected.gamma_out + 32'd8;
    check(full.compare(expected, seen) == "", "gamma_out 8 ulp inside the bound rejected");
    seen.gamma_out = expected.gamma_out + 32'h0000_2000;
    check(full.compare(expected, seen) != "", "gamma_out 2^-10 relative accepted");
    seen = expected;
    seen.lod_minor = expected.lod_minor + 16;
    check(full.compare(expected, seen) == "", "lod_minor +1/16 rejected");
    seen.lod_minor = expected.lod_minor - 17;
    check(full.compare(expected, seen) != "", "lod_minor -17/256 accepted");
    expected = full_response("generic", default_regs());
    seen = expected;
    code = int'($signed(expected.axis_u));
    seen.axis_u = 16'(code + 20);
    check(full.compare(expected, seen) != "", "axis 20 codes long accepted");
    seen.axis_u = 16'(code + 8);
    seen.axis_v = 16'(int'($signed(expected.axis_v)) - 8);
    check(full.compare(expected, seen) == "", "axis 8 codes rotated rejected");
    seen.axis_u = expected.axis_v;
    seen.axis_v = expected.axis_u;
    check(expected.axis_u == expected.axis_v || full.compare(expected, seen) != "",
          "axis swapped accepted");

    expected = full_response("flat_mirror_far_front", default_regs());
    seen = expected;
    seen.gamma_out[0] ^= 1'b1;
    check(full.compare(expected, seen) != "", "flat mirror: gamma_out one ulp off accepted");

    expected = full_response("axis_straight_on", default_regs());
    seen = expected;
    seen.axis_u = 16'h3fff;
    check(full.compare(expected, seen) != "", "straight on: axis one code off accepted");

    expected = full_response("uv_repeated", default_regs());
    seen = expected;
    seen.lod_minor = expected.lod_minor + 1;
    check(full.compare(expected, seen) != "", "degenerate: lod_minor off accepted");
    expected = full_response("nan_t", default_regs());
    seen = expected;
    seen.axis_u = 16'h4000;
    check(full.compare(expected, seen) != "", "error: axis not zero accepted");

    // Without the features the old fields stand.
    expected = case_response("sphere_convex", default_regs());
    check(expected.gamma_out == krl_cases::f32(pow2(-7)
          ) && expected.axis_u == 0 && expected.lod_minor == expected.lod,
          "sphere_convex without the features");
    full.report_checks();
  endtask

  // Rounding of wide integers and of float64 pairs, with no exponent limit
  task automatic test_wide_rounding();
    krl_ref_model::wide_t value, rest;
    real rounded;
    value   = (krl_ref_model::wide_t'(1) <<< 53) + 1;
    rounded = krl_ref_model::wide_round(value, 0, 53, rest);
    check(rounded == pow2(53) && rest == 1, "wide 2^53 + 1 ties to even");
    rounded = krl_ref_model::wide_round(value + 2, 0, 53, rest);
    check(rounded == pow2(53) + 4.0 && rest == -1, "wide 2^53 + 3 rounds up");
    value   = (krl_ref_model::wide_t'(1) <<< 24) + 3;
    rounded = krl_ref_model::wide_round(-value, 0, 24, rest);
    check(rounded == -(pow2(24) + 4.0) && rest == 1, "wide -(2^24 + 3) to 24 bits");
    value   = (krl_ref_model::wide_t'(1) <<< 600) + (krl_ref_model::wide_t'(1) <<< 547) + 1;
    rounded = krl_ref_model::wide_round(value, -298, 53, rest);
    check(rounded == pow2(302) + pow2(250), "wide 2^600 + 2^547 + 1, just above a tie");
    check(krl_ref_model::wide_to_real(krl_ref_model::wide_of(krl_cases::f32(-pow2(-126))), 0
          ) == -pow2(23), "smallest FP32 normal in steps of 2^-149");
    check(krl_ref_model::wide_to_real(krl_ref_model::wide_of(32'h7f7f_ffff), -149) == pow2(128
          ) - pow2(104), "largest FP32 value");

    check(krl_ref_model::round_to_xf(pow2(200) + pow2(176), 0.0) == pow2(200),
          "xf 2^200 tie to even");
    check(krl_ref_model::round_to_xf(pow2(200) + pow2(176), pow2(120)) == pow2(200) + pow2(177),
          "xf 2^200 above the tie by the low part");
    check(krl_ref_model::round_to_xf(-pow2(-700) * (1.0 + pow2(-23)), 0.0) == -pow2(-700
          ) * (1.0 + pow2(-23)), "xf at 2^-700 exact");
    check(krl_ref_model::round_to_fp32(pow2(128) - pow2(103), 0.0) == 32'h7f80_0000,
          "FP32 overflow at the threshold");
    check(krl_ref_model::round_to_fp32(pow2(128) - pow2(103), -pow2(60)) == 32'h7f7f_ffff,
          "FP32 just below the overflow threshold");
    check(krl_ref_model::round_to_fp32(-pow2(-127), 0.0) == 32'h8000_0000, "FP32 flush, negative");

    check(krl_ref_model::outside_fp32(pow2(128)) && !krl_ref_model::outside_fp32(
          pow2(128) - pow2(104)) && krl_ref_model::outside_fp32(pow2(128) - pow2(103)),
          "range edge at 2^128");
    check(!krl_ref_model::outside_fp32(pow2(-126)) && !krl_ref_model::outside_fp32(
          pow2(-126) - pow2(-160)) && krl_ref_model::outside_fp32(-pow2(-127)
          ) && !krl_ref_model::outside_fp32(0.0), "range edge at 2^-126");
  endtask

  // A hit on a right triangle with legs a and b in the xy plane, seen along -z, with UV legs
  // s and r and a 1 x 1 texture
  function automatic void flat_hit(real p0x, real a, real b, real s, real r, real w, real gamma,
                                   real t, output krl_hit_req_t req,
                                   output logic [31:0] rec_words[16],
                                   output logic [31:0] desc_words[8]);
    blank(req, rec_words, desc_words);
    krl_cases::set_vertex(req, 0, p0x, 0.0, 0.0);
    krl_cases::set_vertex(req, 1, p0x + a, 0.0, 0.0);
    krl_cases::set_vertex(req, 2, p0x, b, 0.0);
    krl_cases::set_dir(req, 0.0, 0.0, -1.0);
    krl_cases::set_cone(req, w, gamma, t);
    krl_cases::set_uv(rec_words, 0.0, 0.0, s, 0.0, 0.0, r);
  endfunction

  function automatic krl_hit_rsp_t words_response(krl_ref_model target, string text);
    krl_hit_req_t req;
    logic [31:0] rec_words[16];
    logic [31:0] desc_words[8];
    logic [31:0] words[24];
    int count;
    count = $sscanf(
        text,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        words[0],
        words[1],
        words[2],
        words[3],
        words[4],
        words[5],
        words[6],
        words[7],
        words[8],
        words[9],
        words[10],
        words[11],
        words[12],
        words[13],
        words[14],
        words[15],
        words[16],
        words[17],
        words[18],
        words[19],
        words[20],
        words[21],
        words[22],
        words[23]
    );
    if (count != 24) $fatal(1, "%0d words in a case", count);
    blank(req, rec_words, desc_words);
    for (int k = 0; k < 9; k++) req.pos[k/3][k%3] = words[k];
    for (int k = 0; k < 3; k++) req.dir[k] = words[9+k];
    req.w = words[12];
    req.gamma = words[13];
    req.t = words[14];
    for (int k = 0; k < 9; k++) rec_words[k] = words[15+k];
    desc_words[0] = {16'd63, 16'd63};
    return target.predict(req, rec_words, desc_words, 0, 0, default_regs());
  endfunction

  // Sums whose partial products cancel at two levels, and axis weights that nearly cancel
  task automatic test_deep_cancel();
    krl_hit_rsp_t rsp;
    real nd, expected;

    // c = (0, 0, -1) or A_uv = -1 from terms near 2^254, with cc = 1, cd = ±0.75, dd = 0.875 and a
    // 64 x 64 texture
    nd = log2(0.75) - log2(0.875) / 2.0;
    expected = 6.0 - nd;
    rsp = words_response(
        full,
        {
          "ff000000 ff000000 0 40400000 40000000 0 40000000 3f800000 0 ",
          "3e800000 bf000000 3f400000 3f800000 0 3f800000 ",
          "0 0 3f800000 0 0 3f800000 0 0 0"
        }
    );
    check(rsp.status == KrlStOk && near(full.last_lod_exact, expected, 1.0e-12), $sformatf(
          "world sum cancelling at two levels: status 0x%h, λ %.9f, expected %.9f",
          rsp.status,
          full.last_lod_exact,
          expected
          ));
    rsp = words_response(
        full,
        {
          "0 0 0 3f800000 0 0 0 3f800000 0 ",
          "3e800000 bf000000 3f400000 3f800000 0 3f800000 ",
          "ff000000 ff000000 40400000 40000000 40000000 3f800000 0 0 0"
        }
    );
    check(rsp.status == KrlStOk && near(full.last_lod_exact, expected, 1.0e-12), $sformatf(
          "UV sum cancelling at two levels: status 0x%h, λ %.9f, expected %.9f",
          rsp.status,
          full.last_lod_exact,
          expected
          ));

    // B1 + B2 at 2^-52.5 of B1, where the exact axis is (0.000158, 1.0) and the float64 formula
    // gives (0.0000000074, 1.0)
    rsp = words_response(
        full,
        {
          "144a1610 449276fe df686f95 c5259776 3e7a790f 449a5c1f bb3c55be ",
          "44c1e6bd c4e20eb6 b5a5d8a6 8044c026 341eebc4 3c0464f8 0 3d40518f ",
          "5677396d 63f8bb79 806162c9 17d919ee c361fb38 2dae81e4 0 0 0"
        }
    );
    check(near(full.last_axis[0], 0.000158, 1.0e-6) && near(full.last_axis[1], 1.0, 1.0e-6
          ) && full.last_detail.axis_components && near(
          full.last_detail.axis_float64_u, 7.4e-9, 1.0e-9), $sformatf(
          "axis with nearly cancelling weights (%.9f, %.9f), float64 (%.10f, %.9f)",
          full.last_axis[0],
          full.last_axis[1],
          full.last_detail.axis_float64_u,
          full.last_detail.axis_float64_v
          ));

    // The 640-bit image against the 1,536-bit one, over coordinates from 2^-60 to 2^60
    for (int i = 0; i < 500; i++) begin
      krl_hit_req_t req;
      logic [31:0] rec_words[16];
      logic [31:0] desc_words[8];
      krl_ref_model::huge_t image_exact[2];
      real image[2];
      bit image_zero;
      blank(req, rec_words, desc_words);
      for (int k = 0; k < 9; k++)
      req.pos[k/3][k%3] = krl_cases::f32(dyadic(-60, 60) * (coin_flip() ? 1.0 : -1.0));
      for (int k = 0; k < 3; k++)
      req.dir[k] = krl_cases::f32(dyadic(-20, 20) * (coin_flip() ? 1.0 : -1.0));
      for (int k = 0; k < 6; k++)
      rec_words[k] = krl_cases::f32(dyadic(-30, 30) * (coin_flip() ? 1.0 : -1.0));
      krl_ref_model::exact_axis_image(req, rec_words, image, image_zero);
      krl_ref_model::huge_axis_image(req, rec_words, image_exact);
      check(image[0] == krl_ref_model::huge_to_real(image_exact[0], 5 * krl_ref_model::UnitExponent
            ) && image[1] == krl_ref_model::huge_to_real(
            image_exact[1], 5 * krl_ref_model::UnitExponent), $sformatf(
            "axis image (%g, %g) at 640 bits", image[0], image[1]));
    end
  endtask

  function automatic bit reported(krl_ref_model target, krl_ref_model::range_kind_e kind);
    return target.last_detail.out_of_range[kind];
  endfunction

  // Exact cross products, widths past FP32 and the report of intermediates beyond its range
  task automatic test_range();
    krl_hit_req_t req;
    logic [31:0] rec_words[16];
    logic [31:0] desc_words[8];
    krl_hit_rsp_t rsp, seen;
    krl_ref_model::detail_t detail;
    real threshold;

    // c = (0, 0, -2^-30) from coordinates 2^-110 to 2^81, so cc = 2^-60 and λ = 15
    blank(req, rec_words, desc_words);
    krl_cases::set_vertex(req, 0, pow2(-110), 0.0, 0.0);
    krl_cases::set_vertex(req, 1, pow2(80), pow2(80), 0.0);
    krl_cases::set_vertex(req, 2, pow2(81), pow2(81), 0.0);
    krl_cases::set_dir(req, 0.0, 0.0, -1.0);
    krl_cases::set_cone(req, 1.0, 0.0, 1.0);
    krl_cases::set_uv(rec_words, 0.0, 0.0, 1.0, 0.0, 0.0, 1.0);
    rsp = full.predict(req, rec_words, desc_words, 0, 0, default_regs());
    check(rsp.status == KrlStOk && near(full.last_lod_exact, 15.0, 1.0e-9), $sformatf(
          "window cancel case: status 0x%h, lod %.9f", rsp.status, full.last_lod_exact));

    // e1x = 2^-103 + 2^-149 has a low part below 2^-126, and c_z = 2^-49 - 2^-126 - 2^-149
    blank(req, rec_words, desc_words);
    krl_cases::set_vertex(req, 0, -(pow2(-126) + pow2(-149)), 0.0, 0.0);
    krl_cases::set_vertex(req, 1, pow2(-103) - pow2(-126), 1.0, 0.0);
    krl_cases::set_vertex(req, 2, 0.125, pow2(100), 0.0);
    krl_cases::set_dir(req, 0.0, 0.0, -1.0);
    krl_cases::set_cone(req, 1.0, 0.0, 1.0);
    krl_cases::set_uv(rec_words, 0.0, 0.0, 1.0, 0.0, 0.0, 1.0);
    rsp = full.predict(req, rec_words, desc_words, 0, 0, default_regs());
    check(rsp.status == KrlStOk && near(full.last_lod_exact, 24.5, 1.0e-9) && reported(
          full, krl_ref_model::RangeEdgeLow) && !reported(full, krl_ref_model::RangeCross),
          $sformatf(
          "low part below FP32: status 0x%h, lod %.9f, beyond %s",
          rsp.status,
          full.last_lod_exact,
          krl_ref_model::range_kind_list(
              full.last_detail.out_of_range
          )
          ));

    // A_uv = 1 exactly, after products of 2^100 cancel. In float64, u1 - u0 rounds to -2^100.
    flat_hit(0.0, 1.0, 1.0, 1.0, 1.0, 1.0, 0.0, 1.0, req, rec_words, desc_words);
    krl_cases::set_uv(rec_words, pow2(100), 0.0, 1.0, 1.0, 0.0, 1.0);
    rsp = model.predict(req, rec_words, desc_words, 0, 0, default_regs());
    check(rsp.status == KrlStOk && near(model.last_lod_exact, 0.0, 1.0e-9), $sformatf(
          "A_uv after cancellation: status 0x%h, lod %.9f", rsp.status, model.last_lod_exact));

    // w_hit = 2^200 + 1 and cc = 2^504: w_out is infinite, λ = 200 - 126 - 60 = 14
    flat_hit(0.0, pow2(126), pow2(126), pow2(-60), pow2(-60), 1.0, pow2(100), pow2(100), req,
             rec_words, desc_words);
    krl_cases::set_normals(rec_words, krl_cases::oct_encode(0.0, 0.0, 1.0), krl_cases::oct_encode(
                           0.5, 0.0, 1.0), krl_cases::oct_encode(0.0, 0.5, 1.0));
    rsp = full.predict(req, rec_words, desc_words, 0, 0, default_regs());
    check(rsp.status == KrlStOk && rsp.w_out == 32'h7f80_0000 && near(
          full.last_lod_exact, 14.0, 1.0e-9), $sformatf(
          "w_hit beyond FP32: status 0x%h, w_out 0x%h, lod %.9f",
          rsp.status,
          rsp.w_out,
          full.last_lod_exact
          ));
    check(
        full.last_detail.gamma_value == full.last_detail.gamma_value && !full.last_detail.gamma_exact
          && rsp.gamma_out[30:23] != 8'hff && rsp.gamma_out[30:0] != 0,
        $sformatf(
        "w_hit beyond FP32: gamma_out 0x%h, value %g", rsp.gamma_out, full.last_detail.gamma_value
        ));
    check(reported(full, krl_ref_model::RangeWidthAtHit) && reported(full, krl_ref_model::RangeCross
          ) && reported(full, krl_ref_model::RangeCrossSquared), "w_hit beyond FP32: report");
    seen = rsp;
    seen.w_out = 32'h7f7f_ffff;
    check(full.compare(rsp, seen) != "", "largest finite w_out accepted for 2^200");
    krl_cases::set_normals(rec_words, 32'h1234_5678, 32'h1234_5678, 32'h1234_5678);
    rsp = full.predict(req, rec_words, desc_words, 0, 0, default_regs());
    check(rsp.gamma_out == req.gamma, "w_hit beyond FP32: equal normals pass γ");

    // Legs of 2^-30 and w_hit = 2^110 take γ + 2κ·w_hit past FP32.
    flat_hit(0.0, pow2(-30), pow2(-30), pow2(-60), pow2(-60), pow2(110), 0.0, 1.0, req, rec_words,
             desc_words);
    krl_cases::set_dir(req, 0.25, 0.5, -1.0);
    krl_cases::set_normals(rec_words, krl_cases::oct_encode(0.0, 0.0, 1.0), krl_cases::oct_encode(
                           0.5, 0.0, 1.0), krl_cases::oct_encode(0.0, 0.5, 1.0));
    rsp = full.predict(req, rec_words, desc_words, 0, 0, default_regs());
    check(rsp.gamma_out[30:0] == 31'h7f80_0000 && reported(full, krl_ref_model::RangeCurvatureFactor
          ), $sformatf(
          "gamma_out overflow: 0x%h, value %g", rsp.gamma_out, full.last_detail.gamma_value));
    check(full.compare(rsp, rsp) == "", "gamma_out infinity against itself");
    seen = rsp;
    seen.gamma_out = {rsp.gamma_out[31], 31'h7f7f_ffff};
    check(full.compare(rsp, seen) != "", "largest finite gamma_out accepted for an overflow");
    seen.gamma_out = {!rsp.gamma_out[31], 31'h7f80_0000};
    check(full.compare(rsp, seen) != "", "gamma_out infinity of the other sign accepted");

    // Infinity is accepted exactly when the value plus its bound reaches the threshold.
    threshold = pow2(128) - pow2(103);
    detail = full.last_detail;
    detail.side_ambiguous = 1'b0;
    detail.gamma_value = threshold - pow2(101);
    detail.gamma_bound = pow2(102);
    rsp.gamma_out = krl_ref_model::round_to_fp32(detail.gamma_value, 0.0);
    seen = rsp;
    check(rsp.gamma_out == 32'h7f7f_ffff && full.compare_hit(detail, rsp, seen) == "",
          "largest finite gamma_out");
    seen.gamma_out = 32'h7f80_0000;
    check(full.compare_hit(detail, rsp, seen) == "", "infinity within the bound rejected");
    detail.gamma_bound = pow2(100);
    check(full.compare_hit(detail, rsp, seen) != "", "infinity beyond the bound accepted");
    detail.gamma_value = -detail.gamma_value;
    detail.gamma_bound = pow2(102);
    rsp.gamma_out = krl_ref_model::round_to_fp32(detail.gamma_value, 0.0);
    seen.gamma_out = 32'hff80_0000;
    check(full.compare_hit(detail, rsp, seen) == "", "negative infinity within the bound rejected");
    seen.gamma_out = 32'h7f80_0000;
    check(full.compare_hit(detail, rsp, seen) != "", "positive infinity for a negative value");

    // Legs of 2^100 and w_hit = 2^-100 leave a term far below FP32, so γ = 0 gives a zero.
    flat_hit(0.0, pow2(100), pow2(100), 1.0, 1.0, pow2(-100), 0.0, 1.0, req, rec_words, desc_words);
    krl_cases::set_dir(req, 0.25, 0.5, -1.0);
    krl_cases::set_normals(rec_words, krl_cases::oct_encode(0.0, 0.0, 1.0), krl_cases::oct_encode(
                           0.5, 0.0, 1.0), krl_cases::oct_encode(0.0, 0.5, 1.0));
    rsp = full.predict(req, rec_words, desc_words, 0, 0, default_regs());
    check(rsp.gamma_out[30:0] == 0 && full.compare(rsp, rsp) == "", $sformatf(
          "gamma_out flush: 0x%h", rsp.gamma_out));
    seen = rsp;
    seen.gamma_out = {rsp.gamma_out[31], 31'h1};
    check(full.compare(rsp, seen) != "", "denormal gamma_out accepted");

    // Hits of range_extreme: c beyond FP32, the curvature factor below and above, cc beyond
    rsp = words_response(
        full,
        {
          "ff2aed5b 78837328 c8f8fe5d 811c24b1 c6dea4d1 019830d4 3af955f5 bed2c04b 8004ca05 ",
          "f8f2bfb2 803e51d2 641caf46 6761bf6f 005e196d 410ce20d 475ccee6 86ac0990 e4891041 ",
          "0d4b6f70 08989d69 0022a18a ae303b76 29c16576 f9f8eaa9"
        }
    );
    check(rsp.status == KrlStOk && reported(full, krl_ref_model::RangeCross) && reported(
          full, krl_ref_model::RangeCrossSquared), "c beyond FP32");
    rsp = words_response(
        full,
        {
          "589b035e 5b030fc3 db302867 589b758a 5b030fc7 db302688 589acace 5b030eeb db302496 ",
          "a67317fb 2a470c32 c67cacfc aa12a62e 0 46b162d5 399e559c ba4b9d93 b9af21dc ",
          "3b017ebb bb25452f ba348784 0d256587 0ca4662f 0cc2669b"
        }
    );
    check(reported(full, krl_ref_model::RangeCurvatureFactor) && near(
          full.last_detail.gamma_value, 1.539e-28, 1.0e-31), $sformatf(
          "curvature factor below FP32: gamma %g", full.last_detail.gamma_value));
    rsp = words_response(
        full,
        {
          "aed966e7 af1c74eb 2f490091 afbac577 ae5dea53 2f5a3e06 af640099 b05affe8 2f7251af ",
          "b2d19459 b6bb9c76 d23e74d6 68817d5e 0 440e0160 335f3fa3 b3849821 33834b3c ",
          "b3a82bb9 337d29fe b33d9698 4eb680a2 4d548011 b17a80a4"
        }
    );
    check(reported(full, krl_ref_model::RangeCurvatureFactor) && near(
          full.last_detail.gamma_value / 1.0e32, -1.761, 1.0e-3), $sformatf(
          "curvature factor above FP32: gamma %g", full.last_detail.gamma_value));
    rsp = words_response(
        model,
        {
          "557ace44 d520fb00 d4aa685d 5526730d d5dfb948 55309a86 5412e1d5 d5e17f32 d5beaee6 ",
          "3cdcfb41 bd2579ed c95b5e06 65de06c1 0 44655587 bb7aaa77 bbc2436b bc6bf94b ",
          "bc2760ff 3a6be2b9 bc85ae29 335f8950 3367895a 336e896a"
        }
    );
    check(reported(model, krl_ref_model::RangeCrossSquared) && !reported(
          model, krl_ref_model::RangeAxisWeight) && !reported(
          model, krl_ref_model::RangeCurvatureFactor),
          "cc beyond FP32, and no axis or curvature kinds without the features");
  endtask

  initial begin
    model = new();
    model.set_cfg(KrlCfgMin);
    full = new();
    full.set_cfg(KrlCfgFull);
    test_right_triangles();
    test_closed_form_cases();
    test_cases();
    test_special_values();
    test_w_out();
    test_compare();
    test_accuracy();
    test_curvature();
    test_minor();
    test_axis();
    test_compare_features();
    test_wide_rounding();
    test_range();
    test_deep_cancel();
    $display("krl_ref_model_tb: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
