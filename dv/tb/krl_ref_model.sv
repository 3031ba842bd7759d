// Transaction-level reference model of a hit, in float64
class krl_ref_model;

  // Unclamped, unrounded λ of the last prediction, bias included
  real last_lod_exact;
  bit  last_lod_valid;

  // The last hit lies inside the accuracy range of |w_hit|, |n.d|, both areas and unclamped λ
  bit  last_in_range;

  localparam int LodLowest = -8192;
  localparam int LodHighest = 8191;
  localparam int LodTolerance = 16;

  // FP32 decoding, denormals flushed
  static function automatic bit is_nan(logic [31:0] bits);
    return bits[30:23] == 8'hff && bits[22:0] != 0;
  endfunction

  static function automatic bit is_inf(logic [31:0] bits);
    return bits[30:23] == 8'hff && bits[22:0] == 0;
  endfunction

  static function automatic logic [31:0] flush(logic [31:0] bits);
    return bits[30:23] == 0 ? {bits[31], 31'h0} : bits;
  endfunction

  // Builds the float64 pattern directly, so the conversion is exact.
  static function automatic real to_real(logic [31:0] bits);
    logic [10:0] exponent;
    if (bits[30:23] == 0) return $bitstoreal({bits[31], 63'h0});
    if (bits[30:23] == 8'hff) return $bitstoreal({bits[31], 11'h7ff, bits[22:0] != 0, 51'h0});
    exponent = 11'(bits[30:23]) + 11'd896;
    return $bitstoreal({bits[31], exponent, bits[22:0], 29'h0});
  endfunction

  static function automatic real pow2(int exponent);
    return $bitstoreal({1'b0, 11'(exponent + 1023), 52'h0});
  endfunction

  static function automatic real log2(real value);
    return $ln(value) / $ln(2.0);
  endfunction

  static function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  static function automatic int code_of(krl_lod_t value);
    return int'($signed(value));
  endfunction

  static function automatic real lod_to_real(krl_lod_t value);
    return real'(code_of(value)) / 256.0;
  endfunction

  // Error-free transformations
  static function automatic void two_sum(input real a, input real b, output real sum,
                                         output real error);
    real b_part;
    sum = a + b;
    b_part = sum - a;
    error = (a - (sum - b_part)) + (b - b_part);
  endfunction

  static function automatic void split(input real a, output real high, output real low);
    real scaled;
    scaled = 134217729.0 * a;
    high = scaled - (scaled - a);
    low = a - high;
  endfunction

  static function automatic void two_product(input real a, input real b, output real product,
                                             output real error);
    real a_high, a_low, b_high, b_low;
    product = a * b;
    split(a, a_high, a_low);
    split(b, b_high, b_low);
    error = ((a_high * b_high - product) + a_high * b_low + a_low * b_high) + a_low * b_low;
  endfunction

  // a*b - c*d from the exact partial products, so that a zero result means exactly zero
  static function automatic real diff_of_products(real a, real b, real c, real d);
    real left, left_error, right, right_error;
    two_product(a, b, left, left_error);
    two_product(c, d, right, right_error);
    return (left - right) + (left_error - right_error);
  endfunction

  // Rounds high + low to FP32, nearest even, with results below 2^-126 flushed to signed zero
  static function automatic logic [31:0] round_to_fp32(real high, real low);
    logic [63:0] bits;
    logic        sign;
    int          exponent;
    real ulp, scaled, fraction, rest;
    longint mantissa;
    bits = $realtobits(high);
    sign = bits[63];
    if (high == 0.0) return {sign, 31'h0};
    if (sign) begin
      high = -high;
      low  = -low;
    end
    exponent = int'(bits[62:52]) - 1023;
    ulp = pow2(exponent - 23);
    scaled = high / ulp;
    mantissa = longint'($rtoi(scaled));
    fraction = scaled - real'(mantissa);
    rest = fraction + low / ulp;
    if (rest > 0.5 || (rest == 0.5 && mantissa[0])) mantissa++;
    if (mantissa == 64'sd16777216) begin
      mantissa = 64'sd8388608;
      exponent++;
    end
    if (exponent > 127) return {sign, 8'hff, 23'h0};
    if (exponent < -126) return {sign, 31'h0};
    return {sign, 8'(exponent + 127), mantissa[22:0]};
  endfunction

  // Clamp of an s5.8 code by the register pair, LOD_MAX winning
  static function automatic int clamp_code(int code, krl_lod_regs_t regs);
    int low, high;
    low  = code_of(regs.lod_min);
    high = code_of(regs.lod_max);
    if (code < low) code = low;
    if (code > high) code = high;
    return code;
  endfunction

  static function automatic real clamp_real(real value, krl_lod_regs_t regs);
    real low, high;
    low  = lod_to_real(regs.lod_min);
    high = lod_to_real(regs.lod_max);
    if (value < low) value = low;
    if (value > high) value = high;
    return value;
  endfunction

  // Saturation to s5.8, then round half up
  static function automatic int round_code(real value);
    if (value <= real'(LodLowest) / 256.0) return LodLowest;
    if (value >= real'(LodHighest) / 256.0) return LodHighest;
    return $rtoi($floor(value * 256.0 + 0.5));
  endfunction

  function automatic krl_hit_rsp_t predict(krl_hit_req_t req, logic [31:0] rec_words[16],
                                           logic [31:0] desc_words[8], bit fetch_err, bit desc_err,
                                           krl_lod_regs_t regs);
    krl_hit_rsp_t rsp;
    logic [31:0] fields[15];
    logic [31:0] w_hit_bits;
    bit any_nan, any_inf, record_bad, direction_zero;
    real w, gamma, t, w_hit, w_hit_error;
    real d[3], e1[3], e2[3], c[3], uv[6];
    real cc, cd, dd, area_uv, width_height;
    real nd, nd_raw, x, n_dot_d;
    int low_code;

    rsp = '0;
    rsp.warp = req.warp;
    rsp.lane = req.lane;
    last_lod_exact = 0.0;
    last_lod_valid = 1'b0;
    last_in_range = 1'b0;

    // Request screening
    fields[0] = req.w;
    fields[1] = req.gamma;
    fields[2] = req.t;
    for (int axis = 0; axis < 3; axis++) fields[3+axis] = req.dir[axis];
    for (int vertex = 0; vertex < 3; vertex++) begin
      for (int axis = 0; axis < 3; axis++) fields[6+3*vertex+axis] = req.pos[vertex][axis];
    end
    any_nan = 1'b0;
    any_inf = 1'b0;
    foreach (fields[i]) begin
      any_nan |= is_nan(fields[i]);
      any_inf |= is_inf(fields[i]);
    end

    w = to_real(req.w);
    gamma = to_real(req.gamma);
    t = to_real(req.t);
    for (int axis = 0; axis < 3; axis++) d[axis] = to_real(req.dir[axis]);
    direction_zero = d[0] == 0.0 && d[1] == 0.0 && d[2] == 0.0;

    record_bad = 1'b0;
    for (int i = 0; i < 6; i++) begin
      record_bad |= is_nan(rec_words[i]) || is_inf(rec_words[i]);
      uv[i] = to_real(rec_words[i]);
    end

    if (any_nan) rsp.status = KrlStErrNan;
    else if (any_inf) rsp.status = KrlStErrInf;
    else if (direction_zero) rsp.status = KrlStErrZeroDir;
    else if (fetch_err) rsp.status = KrlStErrFetch;
    else if (desc_err) rsp.status = KrlStErrDesc;
    else if (record_bad) rsp.status = KrlStErrRecord;

    if (status_is_error(rsp.status)) begin
      rsp.lod = regs.lod_max;
      rsp.lod_minor = regs.lod_max;
      return rsp;
    end

    // World and UV cross products
    // Edge differences are exact in float64 when the two coordinates' exponents differ by 29
    // or less. Beyond that a difference is rounded once, to a relative error of 2^-53.
    for (int axis = 0; axis < 3; axis++) begin
      e1[axis] = to_real(req.pos[1][axis]) - to_real(req.pos[0][axis]);
      e2[axis] = to_real(req.pos[2][axis]) - to_real(req.pos[0][axis]);
    end
    c[0] = diff_of_products(e1[1], e2[2], e1[2], e2[1]);
    c[1] = diff_of_products(e1[2], e2[0], e1[0], e2[2]);
    c[2] = diff_of_products(e1[0], e2[1], e1[1], e2[0]);
    cc = c[0] * c[0] + c[1] * c[1] + c[2] * c[2];
    cd = c[0] * d[0] + c[1] * d[1] + c[2] * d[2];
    dd = d[0] * d[0] + d[1] * d[1] + d[2] * d[2];
    area_uv = diff_of_products(uv[2] - uv[0], uv[5] - uv[1], uv[4] - uv[0], uv[3] - uv[1]);
    width_height = (real'(desc_words[0][15:0]) + 1.0) * (real'(desc_words[0][31:16]) + 1.0);

    // Cone at the hit, also the outgoing width
    two_sum(w, gamma * t, w_hit, w_hit_error);
    w_hit_bits = round_to_fp32(w_hit, w_hit_error);
    if (w_hit == 0.0 && w_hit_error == 0.0) w_hit_bits = 32'h0;
    if (req.secondary) begin
      rsp.w_out = w_hit_bits;
      rsp.gamma_out = flush(req.gamma);
    end

    low_code = code_of(regs.lod_min) < code_of(regs.lod_max) ? code_of(regs.lod_min) :
        code_of(regs.lod_max);

    // Both areas are formed in FP32, so one below the normal range reads as zero.
    if (cc < pow2(-126)) begin
      rsp.status = KrlStWorldDegen;
      rsp.lod = regs.lod_max;
    end else if (magnitude(area_uv) < pow2(-126)) begin
      rsp.status = KrlStUvDegen;
      rsp.lod = krl_lod_t'(low_code);
    end else if (w_hit_bits[30:0] == 0) begin
      // The cone is at its focus, so λ is minus infinity.
      rsp.status = KrlStOk;
      rsp.lod = krl_lod_t'(low_code);
      last_lod_exact = $bitstoreal(64'hfff0_0000_0000_0000);
    end else begin
      rsp.status = KrlStOk;
      nd = lod_to_real(regs.nd_clamp);
      if (cd != 0.0) begin
        nd_raw = log2(magnitude(cd)) - log2(cc) / 2.0 - log2(dd) / 2.0;
        if (nd_raw > nd) nd = nd_raw;
      end
      x = log2(magnitude(w_hit)) - nd + log2(magnitude(area_uv)) / 2.0 - log2(cc) / 4.0 +
          log2(width_height) / 2.0 + lod_to_real(regs.lod_bias);
      rsp.lod = krl_lod_t'(clamp_code(round_code(x), regs));
      last_lod_exact = x;
      last_lod_valid = 1'b1;

      // Accuracy range, areas taken as triangle areas
      n_dot_d = magnitude(cd) / $sqrt(cc * dd);
      last_in_range = magnitude(w_hit) >= pow2(-20) && magnitude(w_hit) <= pow2(10) &&
          n_dot_d >= pow2(-10) && $sqrt(cc) / 2.0 >= pow2(-30) && $sqrt(cc) / 2.0 <= pow2(20) &&
          magnitude(area_uv) / 2.0 >= pow2(-30) && magnitude(area_uv) / 2.0 <= pow2(20) &&
          x > lod_to_real(regs.lod_min) && x < lod_to_real(regs.lod_max);
    end
    rsp.lod_minor = rsp.lod;
    return rsp;
  endfunction

  // FP32 position on a number line without denormals, zero at the origin
  static function automatic longint ordinal(logic [31:0] bits);
    longint position;
    position = bits[30:23] == 0 ? 0 : (longint'(bits[30:23]) - 1) * 64'sd8388608 +
        longint'(bits[22:0]) + 1;
    return bits[31] ? -position : position;
  endfunction

  static function automatic bit fp32_close(logic [31:0] expected, logic [31:0] seen);
    longint distance;
    if (seen == expected) return 1'b1;
    if (is_nan(seen) || (seen[30:23] == 0 && seen[22:0] != 0)) return 1'b0;
    if (seen[30:0] == 0 && seen[31] != expected[31]) return 1'b0;
    if (expected[30:0] == 0) return 1'b0;
    distance = ordinal(seen) - ordinal(expected);
    return distance >= -1 && distance <= 1;
  endfunction

  function automatic string compare(krl_hit_rsp_t expected, krl_hit_rsp_t seen);
    int expected_lod, seen_lod;
    expected_lod = code_of(expected.lod);
    seen_lod = code_of(seen.lod);
    if (seen.warp != expected.warp || seen.lane != expected.lane)
      return $sformatf(
          "warp %0d lane %0d, expected warp %0d lane %0d",
          seen.warp,
          seen.lane,
          expected.warp,
          expected.lane
      );
    if (seen.status != expected.status)
      return $sformatf(
          "status 0x%h, expected 0x%h (%s)", seen.status, expected.status, expected.status.name()
      );
    if (seen.lod_minor != seen.lod)
      return $sformatf(
          "lod_minor %.6f differs from lod %.6f", lod_to_real(seen.lod_minor), lod_to_real(seen.lod)
      );
    if (expected.status == KrlStOk) begin
      if (seen_lod - expected_lod > LodTolerance || expected_lod - seen_lod > LodTolerance)
        return $sformatf(
            "lod %.6f, expected %.6f within 1/16",
            real'(seen_lod) / 256.0,
            real'(expected_lod) / 256.0
        );
    end else if (seen_lod != expected_lod) begin
      return $sformatf("lod %.6f, expected exactly %.6f", real'(seen_lod) / 256.0,
                       real'(expected_lod) / 256.0);
    end
    if (seen.axis_u != expected.axis_u || seen.axis_v != expected.axis_v)
      return $sformatf(
          "axis (0x%h, 0x%h), expected (0x%h, 0x%h)",
          seen.axis_u,
          seen.axis_v,
          expected.axis_u,
          expected.axis_v
      );
    if (!fp32_close(expected.w_out, seen.w_out))
      return $sformatf("w_out 0x%h, expected 0x%h within 1 ulp", seen.w_out, expected.w_out);
    if (seen.gamma_out != expected.gamma_out)
      return $sformatf("gamma_out 0x%h, expected 0x%h", seen.gamma_out, expected.gamma_out);
    return "";
  endfunction

endclass
