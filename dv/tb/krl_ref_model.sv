// Transaction-level reference model of a hit, in float64
typedef class krl_accuracy;

// Exact sums of products at Width bits, for values of InW bits whose bit lengths fit. Narrow
// widths save time, because a multiply costs about the square of its width.
class krl_exact_sums #(
    int Width = 320,
    int InW   = 640
);
  typedef logic signed [Width-1:0] value_t;
  typedef logic signed [InW-1:0] in_t;

  // c·c and c·d
  static function automatic void face_sums(input in_t face[6], input in_t dir[6], output in_t cc,
                                           output in_t cd);
    value_t cc_value, cd_value;
    cc_value = '0;
    cd_value = '0;
    for (int axis = 0; axis < 3; axis++) begin
      cc_value += value_t'(face[axis]) * value_t'(face[axis]);
      cd_value += value_t'(face[axis]) * value_t'(dir[axis]);
    end
    cc = in_t'(cc_value);
    cd = in_t'(cd_value);
  endfunction

  // (du1·B1 + du2·B2, dv1·B1 + dv2·B2) from the edges e1 and e2, d and (du1, dv1, du2, dv2)
  static function automatic void axis_image(input in_t edges[6], input in_t dir[6],
                                            input in_t uv[6], output in_t image[2]);
    value_t e1[3], e2[3], d[3], de1, de2, e11, e22, e12, b1, b2;
    de1 = '0;
    de2 = '0;
    e11 = '0;
    e22 = '0;
    e12 = '0;
    for (int axis = 0; axis < 3; axis++) begin
      e1[axis] = value_t'(edges[axis]);
      e2[axis] = value_t'(edges[3+axis]);
      d[axis]  = value_t'(dir[axis]);
      de1 += d[axis] * e1[axis];
      de2 += d[axis] * e2[axis];
      e11 += e1[axis] * e1[axis];
      e22 += e2[axis] * e2[axis];
      e12 += e1[axis] * e2[axis];
    end
    b1 = de1 * e22 - de2 * e12;
    b2 = de2 * e11 - de1 * e12;
    image[0] = in_t'(value_t'(uv[0]) * b1 + value_t'(uv[2]) * b2);
    image[1] = in_t'(value_t'(uv[1]) * b1 + value_t'(uv[3]) * b2);
  endfunction
endclass

class krl_ref_model;

  // Optional features of the build under test
  bit en_aniso;
  bit en_curvature;
  bit configured;

  // Intermediates of the hit path that can leave the FP32 range
  typedef enum int {
    RangeCross,
    RangeCrossSquared,
    RangeCrossDotDir,
    RangeAreaUv,
    RangeWidthAtHit,
    RangeCurvatureSum,
    RangeCurvatureFactor,
    RangeCurvatureProduct,
    RangeNormalProduct,
    RangeAxisWeight,
    RangeAxisImage,
    RangeEdgeLow,
    NumRangeKinds
  } range_kind_e;

  // Float64 values behind a prediction that the response fields cannot carry
  typedef struct {
    krl_hit_req_t           req;
    krl_lod_regs_t          regs;
    bit                     gamma_exact;
    real                    gamma_value;
    real                    gamma_flipped;
    bit                     side_ambiguous;
    real                    gamma_bound;
    bit                     axis_fixed;
    bit                     axis_components;
    real                    axis_u;
    real                    axis_v;
    bit                     axis_float64_close;
    real                    axis_float64_u;
    real                    axis_float64_v;
    bit                     minor_in_range;
    real                    minor_value;
    bit                     lod_fixed;
    bit                     minor_fixed;
    real                    w_hit_value;
    bit [NumRangeKinds-1:0] out_of_range;
  } detail_t;

  typedef struct {
    real hi;
    real lo;
  } dd_t;

  // Float64 values of the last prediction, which the caller keeps with its hit
  detail_t last_detail;

  // λ_minor statistics, kept when a test sets this
  krl_accuracy minor_accuracy;

  // Checks made by compare() on responses that matched
  int unsigned gamma_exact_checks;
  int unsigned gamma_bound_checks;
  int unsigned side_ambiguous_checks;
  int unsigned minor_checks;
  int unsigned axis_component_checks;
  int unsigned axis_float64_far;
  int unsigned axis_length_checks;
  int unsigned axis_fixed_checks;
  int unsigned lod_fixed_checks;
  int unsigned minor_fixed_checks;

  // Predictions per status, and per intermediate that left the FP32 range
  int unsigned predicted_status[16];
  int unsigned range_hits[NumRangeKinds];

  // Last prediction, for the model's self-test
  real last_kappa;
  real last_lod_minor_exact;
  real last_axis[2];

  // Unclamped, unrounded λ of the last prediction, bias included
  real last_lod_exact;
  bit last_lod_valid;

  // The last hit lies inside the accuracy range of |w_hit|, |n.d|, both areas and unclamped λ
  bit last_in_range;

  localparam int LodLowest = -8192;
  localparam int LodHighest = 8191;
  localparam int LodTolerance = 16;
  localparam int AxisOne = 16384;
  localparam int MinorLimit = -4;

  function new();
    configured = 1'b0;
    en_aniso = 1'b0;
    en_curvature = 1'b0;
  endfunction

  function void set_cfg(krl_cfg_t cfg);
    en_aniso = cfg.en_aniso;
    en_curvature = cfg.en_curvature;
    configured = 1'b1;
  endfunction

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

  // Biased exponent of the largest component of d
  static function automatic int largest_exponent(fp32_t [2:0] dir);
    int largest;
    largest = 0;
    for (int axis = 0; axis < 3; axis++)
    if (int'(dir[axis][30:23]) > largest) largest = int'(dir[axis][30:23]);
    return largest;
  endfunction

  // Components of d that survive the block's scaling of d into [1, 2). A component more than
  // 126 binades below the largest one lands below the FP32 normal range there and counts as zero.
  static function automatic bit [2:0] direction_kept(fp32_t [2:0] dir);
    bit [2:0] kept;
    int largest;
    largest = largest_exponent(dir);
    for (int axis = 0; axis < 3; axis++)
    kept[axis] = dir[axis][30:23] != 0 && int'(dir[axis][30:23]) + 126 >= largest;
    return kept;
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

  // FP32 values are multiples of 2^-149 below 2^128, so a difference takes 279 bits, and a
  // product of two differences, or a sum of two such products, fits in 640 bits. c·c takes
  // 1,122 bits and the image du1·B1 + du2·B2 of the major axis about 1,400, so those are summed
  // in 1,536 bits. A multiply at that width costs twelve at 640 bits, so a product is taken at
  // 640 bits whenever its factors fit once their common powers of two are shifted out.
  localparam int WideW = 640;
  localparam int NarrowW = 320;
  localparam int HugeW = 1536;
  localparam int UnitExponent = -149;
  typedef logic signed [WideW-1:0] wide_t;
  typedef logic signed [HugeW-1:0] huge_t;

  // FP32 value as an integer count of 2^-149, denormals flushed
  static function automatic wide_t wide_of(logic [31:0] bits);
    wide_t value;
    if (bits[30:23] == 0) return '0;
    value = '0;
    value[23:0] = {1'b1, bits[22:0]};
    value = value <<< (int'(bits[30:23]) - 1);
    return bits[31] ? -value : value;
  endfunction

  // value·2^unit rounded once to the given number of significant bits, nearest even, with no
  // exponent limit. rest gets what rounding dropped, in the same unit.
  static function automatic real huge_round(huge_t value, int unit, int precision,
                                            output huge_t rest);
    logic [HugeW-1:0] size, kept, dropped, half;
    int top, shift;
    bit negative;
    rest = '0;
    if (value == 0) return 0.0;
    negative = value < 0;
    size = negative ? -value : value;
    top = huge_exponent(value, 0);
    shift = top >= precision ? top - precision + 1 : 0;
    kept = size >> shift;
    if (shift > 0) begin
      dropped = size - (kept << shift);
      half = '0;
      half[shift-1] = 1'b1;
      if (dropped > half || (dropped == half && kept[0])) kept++;
    end
    rest = value - (negative ? -(kept << shift) : (kept << shift));
    return (negative ? -1.0 : 1.0) * real'(longint'(kept[53:0])) * pow2(shift + unit);
  endfunction

  // The same at 640 bits, for the many values that fit, because it runs several times faster
  static function automatic real wide_round(wide_t value, int unit, int precision,
                                            output wide_t rest);
    logic [WideW-1:0] size, kept, dropped, half;
    int top, shift;
    bit negative;
    rest = '0;
    if (value == 0) return 0.0;
    negative = value < 0;
    size = negative ? -value : value;
    top = wide_exponent(value, 0);
    shift = top >= precision ? top - precision + 1 : 0;
    kept = size >> shift;
    if (shift > 0) begin
      dropped = size - (kept << shift);
      half = '0;
      half[shift-1] = 1'b1;
      if (dropped > half || (dropped == half && kept[0])) kept++;
    end
    rest = value - (negative ? -(kept << shift) : (kept << shift));
    return (negative ? -1.0 : 1.0) * real'(longint'(kept[53:0])) * pow2(shift + unit);
  endfunction

  // Exponent of the leading bit of a non-zero value
  static function automatic int huge_exponent(huge_t value, int unit);
    logic [HugeW-1:0] size;
    int top;
    size = value < 0 ? -value : value;
    top  = HugeW - 1;
    while (top >= 64 && size[top-:64] == 0) top -= 64;
    while (top > 0 && !size[top]) top--;
    return top + unit;
  endfunction

  static function automatic int wide_exponent(wide_t value, int unit);
    logic [WideW-1:0] size;
    int top;
    size = value < 0 ? -value : value;
    top  = WideW - 1;
    while (top >= 64 && size[top-:64] == 0) top -= 64;
    while (top > 0 && !size[top]) top--;
    return top + unit;
  endfunction

  static function automatic real huge_to_real(huge_t value, int unit);
    huge_t rest;
    return huge_round(value, unit, 53, rest);
  endfunction

  static function automatic real wide_to_real(wide_t value, int unit);
    wide_t rest;
    return wide_round(value, unit, 53, rest);
  endfunction

  // Trailing zero bits of a non-zero value
  static function automatic int huge_trailing(huge_t value);
    int low;
    low = 0;
    while (low + 64 < HugeW && value[low+:64] == 0) low += 64;
    while (low + 1 < HugeW && !value[low]) low++;
    return low;
  endfunction

  // Exact product, at 640 bits where the factors fit once their trailing zeros are shifted out
  static function automatic huge_t huge_product(huge_t a, huge_t b);
    int a_low, b_low;
    huge_t a_part, b_part;
    if (a == 0 || b == 0) return '0;
    a_low  = huge_trailing(a);
    b_low  = huge_trailing(b);
    a_part = a >>> a_low;
    b_part = b >>> b_low;
    if (huge_exponent(a_part, 0) + huge_exponent(b_part, 0) + 3 < WideW)
      return huge_t'(wide_t'(a_part) * wide_t'(b_part)) <<< (a_low + b_low);
    return (a_part * b_part) <<< (a_low + b_low);
  endfunction

  static function automatic int wide_trailing(wide_t value);
    int low;
    low = 0;
    while (low + 64 < WideW && value[low+:64] == 0) low += 64;
    while (low + 1 < WideW && !value[low]) low++;
    return low;
  endfunction

  // Shifts the trailing zeros that the values share out of them and returns the shift. length
  // gets the bit length of the largest magnitude.
  static function automatic int wide_strip(inout wide_t values[6], output int length);
    int shift;
    shift  = WideW;
    length = 0;
    foreach (values[i])
    if (values[i] != 0 && wide_trailing(values[i]) < shift) shift = wide_trailing(values[i]);
    if (shift == WideW) return 0;
    foreach (values[i]) begin
      values[i] = values[i] >>> shift;
      if (values[i] != 0 && wide_exponent(values[i], 0) >= length)
        length = wide_exponent(values[i], 0) + 1;
    end
    return shift;
  endfunction

  static function automatic void wide_edges(krl_hit_req_t req, output wide_t edge1[3],
                                            output wide_t edge2[3]);
    for (int axis = 0; axis < 3; axis++) begin
      edge1[axis] = wide_of(req.pos[1][axis]) - wide_of(req.pos[0][axis]);
      edge2[axis] = wide_of(req.pos[2][axis]) - wide_of(req.pos[0][axis]);
    end
  endfunction

  // Exact cross product of the edges, in units of 2^-298
  static function automatic void wide_cross(krl_hit_req_t req, output wide_t c[3]);
    wide_t edge1[3], edge2[3];
    wide_edges(req, edge1, edge2);
    for (int axis = 0; axis < 3; axis++) begin
      int next = (axis + 1) % 3, last = (axis + 2) % 3;
      c[axis] = edge1[next] * edge2[last] - edge1[last] * edge2[next];
    end
  endfunction

  // Exact cross product of the edges, kept to 106 bits as high and low float64 parts
  static function automatic void exact_cross(krl_hit_req_t req, output dd_t c[3]);
    wide_t exact[3];
    wide_cross(req, exact);
    cross_parts(exact, c);
  endfunction

  static function automatic void cross_parts(wide_t exact[3], output dd_t c[3]);
    wide_t rest;
    for (int axis = 0; axis < 3; axis++) begin
      c[axis].hi = wide_round(exact[axis], 2 * UnitExponent, 53, rest);
      c[axis].lo = wide_to_real(rest, 2 * UnitExponent);
    end
  endfunction

  // Exact du1·dv2 - du2·dv1, in units of 2^-298
  static function automatic wide_t wide_area_uv(logic [31:0] rec_words[16]);
    wide_t du1, dv1, du2, dv2;
    du1 = wide_of(rec_words[2]) - wide_of(rec_words[0]);
    dv1 = wide_of(rec_words[3]) - wide_of(rec_words[1]);
    du2 = wide_of(rec_words[4]) - wide_of(rec_words[0]);
    dv2 = wide_of(rec_words[5]) - wide_of(rec_words[1]);
    return du1 * dv2 - du2 * dv1;
  endfunction

  static function automatic real exact_area_uv(logic [31:0] rec_words[16]);
    return wide_to_real(wide_area_uv(rec_words), 2 * UnitExponent);
  endfunction

  // c·c and c·d from the exact c, each rounded once to float64, and whether c·c rounded to 24
  // bits lies below 2^-126. dir is d as the block scales it. The sums are taken at 320 or 640 bits
  // once the shared powers of two are shifted out, and at 1,536 bits when they still do not fit.
  static function automatic void exact_face_sums(wide_t face[3], fp32_t [2:0] dir, output real cc,
                                                 output real cd, output bit world_zero);
    wide_t face_part[6], dir_part[6], cc_small, cd_small, rest;
    huge_t cc_exact, cd_exact, huge_rest;
    int face_shift, dir_shift, face_length, dir_length, longest;
    foreach (face_part[i]) begin
      face_part[i] = i < 3 ? face[i] : '0;
      dir_part[i]  = i < 3 ? wide_of(dir[i]) : '0;
    end
    face_shift = wide_strip(face_part, face_length);
    dir_shift = wide_strip(dir_part, dir_length);
    longest = face_length > dir_length ? face_length : dir_length;

    if (face_length + longest + 3 < WideW) begin
      if (face_length + longest + 3 < NarrowW)
        krl_exact_sums#(NarrowW, WideW)::face_sums(face_part, dir_part, cc_small, cd_small);
      else krl_exact_sums#(WideW, WideW)::face_sums(face_part, dir_part, cc_small, cd_small);
      cc = wide_to_real(cc_small, 4 * UnitExponent + 2 * face_shift);
      cd = wide_to_real(cd_small, 3 * UnitExponent + face_shift + dir_shift);
      world_zero = magnitude(wide_round(cc_small, 4 * UnitExponent + 2 * face_shift, 24, rest)) <
          pow2(-126);
      return;
    end

    cc_exact = '0;
    cd_exact = '0;
    for (int axis = 0; axis < 3; axis++) begin
      cc_exact += huge_product(huge_t'(face[axis]), huge_t'(face[axis]));
      cd_exact += huge_product(huge_t'(face[axis]), huge_t'(wide_of(dir[axis])));
    end
    cc = huge_to_real(cc_exact, 4 * UnitExponent);
    cd = huge_to_real(cd_exact, 3 * UnitExponent);
    world_zero = magnitude(huge_round(cc_exact, 4 * UnitExponent, 24, huge_rest)) < pow2(-126);
  endfunction

  // The axis image (du1·B1 + du2·B2, dv1·B1 + dv2·B2), exact in units of 2^-745, with d as the
  // block scales it
  static function automatic void huge_axis_image(krl_hit_req_t req, logic [31:0] rec_words[16],
                                                 output huge_t image[2]);
    wide_t edge1[3], edge2[3], d[3], de1, de2, e11, e22, e12;
    huge_t b1, b2, du1, dv1, du2, dv2;
    wide_edges(req, edge1, edge2);
    for (int axis = 0; axis < 3; axis++) d[axis] = wide_of(req.dir[axis]);
    de1 = '0;
    de2 = '0;
    e11 = '0;
    e22 = '0;
    e12 = '0;
    for (int axis = 0; axis < 3; axis++) begin
      de1 += d[axis] * edge1[axis];
      de2 += d[axis] * edge2[axis];
      e11 += edge1[axis] * edge1[axis];
      e22 += edge2[axis] * edge2[axis];
      e12 += edge1[axis] * edge2[axis];
    end
    b1 = huge_product(huge_t'(de1), huge_t'(e22)) - huge_product(huge_t'(de2), huge_t'(e12));
    b2 = huge_product(huge_t'(de2), huge_t'(e11)) - huge_product(huge_t'(de1), huge_t'(e12));
    du1 = huge_t'(wide_of(rec_words[2])) - huge_t'(wide_of(rec_words[0]));
    dv1 = huge_t'(wide_of(rec_words[3])) - huge_t'(wide_of(rec_words[1]));
    du2 = huge_t'(wide_of(rec_words[4])) - huge_t'(wide_of(rec_words[0]));
    dv2 = huge_t'(wide_of(rec_words[5])) - huge_t'(wide_of(rec_words[1]));
    image[0] = huge_product(du1, b1) + huge_product(du2, b2);
    image[1] = huge_product(dv1, b1) + huge_product(dv2, b2);
  endfunction

  // The axis image rounded once to float64, at the narrowest of the face sums' widths that fits
  static function automatic void exact_axis_image(krl_hit_req_t req, logic [31:0] rec_words[16],
                                                  output real image[2], output bit image_zero);
    wide_t edge1[3], edge2[3], edge_part[6], dir_part[6], uv_part[6];
    wide_t image_small[2];
    huge_t image_exact[2];
    int edge_shift, dir_shift, uv_shift, edge_length, dir_length, uv_length, length, unit;
    wide_edges(req, edge1, edge2);
    for (int axis = 0; axis < 3; axis++) begin
      edge_part[axis] = edge1[axis];
      edge_part[3+axis] = edge2[axis];
      dir_part[axis] = wide_of(req.dir[axis]);
      dir_part[3+axis] = '0;
    end
    for (int k = 0; k < 4; k++) uv_part[k] = wide_of(rec_words[2+k]) - wide_of(rec_words[k%2]);
    uv_part[4] = '0;
    uv_part[5] = '0;
    edge_shift = wide_strip(edge_part, edge_length);
    dir_shift = wide_strip(dir_part, dir_length);
    uv_shift = wide_strip(uv_part, uv_length);

    // Each partial sum is shorter than the image, so the image's length decides the width.
    length = uv_length + dir_length + 3 * edge_length + 8;
    if (length < WideW) begin
      if (length < NarrowW)
        krl_exact_sums#(NarrowW, WideW)::axis_image(edge_part, dir_part, uv_part, image_small);
      else krl_exact_sums#(WideW, WideW)::axis_image(edge_part, dir_part, uv_part, image_small);
      unit = 5 * UnitExponent + uv_shift + dir_shift + 3 * edge_shift;
      image_zero = image_small[0] == 0 && image_small[1] == 0;
      foreach (image[k]) image[k] = wide_to_real(image_small[k], unit);
      return;
    end

    huge_axis_image(req, rec_words, image_exact);
    image_zero = image_exact[0] == 0 && image_exact[1] == 0;
    foreach (image[k]) image[k] = huge_to_real(image_exact[k], 5 * UnitExponent);
  endfunction

  // The difference is split into a high part of 24 bits and the exact rest. A rest below 2^-126
  // is lost to an FP32 low part.
  static function automatic bit edge_low_below_fp32(logic [31:0] a, logic [31:0] b);
    wide_t rest;
    real   low;
    void'(wide_round(wide_of(a) - wide_of(b), UnitExponent, 24, rest));
    low = wide_to_real(rest, UnitExponent);
    return low != 0.0 && magnitude(low) < pow2(-126);
  endfunction

  // Double-double arithmetic, for the projection of d onto the plane
  static function automatic dd_t dd_of(real value);
    dd_t result;
    result.hi = value;
    result.lo = 0.0;
    return result;
  endfunction

  static function automatic dd_t dd_difference(real a, real b);
    dd_t result;
    two_sum(a, -b, result.hi, result.lo);
    return result;
  endfunction

  static function automatic dd_t dd_add(dd_t a, dd_t b);
    dd_t result;
    real sum, error;
    two_sum(a.hi, b.hi, sum, error);
    error += a.lo + b.lo;
    two_sum(sum, error, result.hi, result.lo);
    return result;
  endfunction

  static function automatic dd_t dd_negate(dd_t a);
    a.hi = -a.hi;
    a.lo = -a.lo;
    return a;
  endfunction

  static function automatic dd_t dd_multiply(dd_t a, dd_t b);
    dd_t result;
    real product, error;
    two_product(a.hi, b.hi, product, error);
    error += a.hi * b.lo + a.lo * b.hi;
    two_sum(product, error, result.hi, result.lo);
    return result;
  endfunction

  // a*b - c*d
  static function automatic dd_t dd_cross_term(dd_t a, dd_t b, dd_t c, dd_t d);
    return dd_add(dd_multiply(a, b), dd_negate(dd_multiply(c, d)));
  endfunction

  static function automatic void dd_cross(input dd_t a[3], input dd_t b[3], output dd_t c[3]);
    c[0] = dd_cross_term(a[1], b[2], a[2], b[1]);
    c[1] = dd_cross_term(a[2], b[0], a[0], b[2]);
    c[2] = dd_cross_term(a[0], b[1], a[1], b[0]);
  endfunction

  static function automatic dd_t dd_dot(dd_t a[3], dd_t b[3]);
    return
        dd_add(dd_add(dd_multiply(a[0], b[0]), dd_multiply(a[1], b[1])), dd_multiply(a[2], b[2]));
  endfunction

  // Octahedral normal, x in bits 15:0 and y in bits 31:16, decoded and normalized
  static function automatic void oct_decode(input logic [31:0] word, output real normal[3]);
    real fx, fy, nx, ny, nz, length;
    fx = real'($signed(word[15:0])) / 32767.0;
    fy = real'($signed(word[31:16])) / 32767.0;
    if (fx < -1.0) fx = -1.0;
    if (fy < -1.0) fy = -1.0;
    nx = fx;
    ny = fy;
    nz = 1.0 - magnitude(fx) - magnitude(fy);
    if (nz < 0.0) begin
      nx = (1.0 - magnitude(fy)) * (fx >= 0.0 ? 1.0 : -1.0);
      ny = (1.0 - magnitude(fx)) * (fy >= 0.0 ? 1.0 : -1.0);
    end
    length = $sqrt(nx * nx + ny * ny + nz * nz);
    normal[0] = nx / length;
    normal[1] = ny / length;
    normal[2] = nz / length;
  endfunction

  static function automatic real norm3(real v[3]);
    return $sqrt(v[0] * v[0] + v[1] * v[1] + v[2] * v[2]);
  endfunction

  // Rounds high + low to 24 significant bits, nearest even, with no exponent limit. low must be
  // below half an ulp of high, as the error of a float64 sum is.
  static function automatic real round_to_xf(real high, real low);
    logic [63:0] bits;
    int exponent;
    real ulp, scaled, fraction, sign;
    longint mantissa;
    bits = $realtobits(high);

    // Below 2^-990 a value is only told apart from the FP32 range, so it is kept as it is.
    if (high == 0.0 || bits[62:52] < 11'd33) return high;
    sign = bits[63] ? -1.0 : 1.0;
    high = magnitude(high);
    low = sign * low;
    exponent = int'(bits[62:52]) - 1023;
    ulp = pow2(exponent - 23);
    scaled = high / ulp;
    mantissa = longint'($rtoi(scaled));
    fraction = scaled - real'(mantissa);

    // The fraction has 29 bits, so low can only break a tie.
    if (fraction > 0.5 || (fraction == 0.5 && (low > 0.0 || (low == 0.0 && mantissa[0]))))
      mantissa++;
    return sign * real'(mantissa) * ulp;
  endfunction

  static function automatic real signed_zero(real value);
    logic [63:0] bits;
    bits = $realtobits(value);
    return $bitstoreal({bits[63], 63'h0});
  endfunction

  // A value of 24 significant bits in FP32: infinity at 2^128 and above, and a zero of the same
  // sign below 2^-126
  static function automatic logic [31:0] fp32_of(real value);
    logic [63:0] bits;
    int exponent;
    bits = $realtobits(value);
    exponent = int'(bits[62:52]) - 1023;
    if (value == 0.0 || exponent < -126) return {bits[63], 31'h0};
    if (exponent > 127) return {bits[63], 8'hff, 23'h0};
    return {bits[63], 8'(exponent + 127), bits[51:29]};
  endfunction

  // Rounds high + low to FP32, nearest even, with results below 2^-126 flushed to signed zero
  static function automatic logic [31:0] round_to_fp32(real high, real low);
    return fp32_of(round_to_xf(high, low));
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

  // Every value within 1/16 of this one gives the same code, as happens more than 1/16 beyond a
  // clamp or the s5.8 range, so the block must return exactly that code.
  static function automatic bit code_fixed(real value, krl_lod_regs_t regs);
    return clamp_code(round_code(value - 1.0 / 16.0), regs) ==
        clamp_code(round_code(value + 1.0 / 16.0), regs);
  endfunction

  function automatic krl_hit_rsp_t predict(krl_hit_req_t req, logic [31:0] rec_words[16],
                                           logic [31:0] desc_words[8], bit fetch_err, bit desc_err,
                                           krl_lod_regs_t regs);
    krl_hit_rsp_t rsp;
    logic [31:0] fields[15];
    logic [31:0] w_hit_bits;
    krl_hit_req_t scaled_req;
    bit [2:0] kept;
    bit any_nan, any_inf, record_bad, direction_zero;
    real w, gamma, t, w_hit, w_hit_error;
    real d[3], e1[3], e2[3], c[3], uv[6], w_hit_rounded, w_hit_flushed;
    dd_t face[3];
    wide_t face_exact[3], dir_exact[3], dd_exact, area_exact, area_rest;
    bit world_zero;
    real cc, cd, dd, area_uv, area_rounded, width_height;
    real nd, nd_raw, x, x_minor, n_dot_d;
    bit in_range_geometry;
    int low_code, minor_code;
    detail_t detail;

    if (!configured) $fatal(1, "krl_ref_model: predict() before set_cfg()");
    rsp = '0;
    rsp.warp = req.warp;
    rsp.lane = req.lane;
    last_lod_exact = 0.0;
    last_lod_valid = 1'b0;
    last_in_range = 1'b0;
    last_kappa = 0.0;
    last_lod_minor_exact = 0.0;
    last_axis = '{0.0, 0.0};
    last_detail = '{default: 0};
    last_detail.req = req;
    last_detail.regs = regs;
    last_detail.gamma_exact = 1'b1;
    last_detail.lod_fixed = 1'b1;
    last_detail.minor_fixed = 1'b1;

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

    // Direction as the block scales it
    kept = direction_kept(req.dir);
    scaled_req = req;
    for (int axis = 0; axis < 3; axis++) begin
      if (kept[axis]) continue;
      d[axis] = 0.0;
      scaled_req.dir[axis] = {req.dir[axis][31], 31'h0};
    end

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
      predicted_status[rsp.status]++;
      return rsp;
    end

    // Cross products formed exactly and rounded once. The edges kept for the curvature term are
    // float64 differences, rounded once.
    for (int axis = 0; axis < 3; axis++) begin
      e1[axis] = to_real(req.pos[1][axis]) - to_real(req.pos[0][axis]);
      e2[axis] = to_real(req.pos[2][axis]) - to_real(req.pos[0][axis]);
    end
    wide_cross(req, face_exact);
    cross_parts(face_exact, face);
    for (int axis = 0; axis < 3; axis++) c[axis] = face[axis].hi;
    exact_face_sums(face_exact, scaled_req.dir, cc, cd, world_zero);
    dd_exact = '0;
    for (int axis = 0; axis < 3; axis++) begin
      dir_exact[axis] = wide_of(scaled_req.dir[axis]);
      dd_exact += dir_exact[axis] * dir_exact[axis];
    end
    dd = wide_to_real(dd_exact, 2 * UnitExponent);
    area_exact = wide_area_uv(rec_words);
    area_uv = wide_to_real(area_exact, 2 * UnitExponent);
    width_height = (real'(desc_words[0][15:0]) + 1.0) * (real'(desc_words[0][31:16]) + 1.0);

    // Cone at the hit, rounded to 24 bits with no exponent limit and flushed below 2^-126. The
    // outgoing width is that value in FP32, so it can be infinite.
    two_sum(w, gamma * t, w_hit, w_hit_error);
    w_hit_rounded = round_to_xf(w_hit, w_hit_error);
    w_hit_flushed = magnitude(w_hit_rounded) < pow2(-126) ? signed_zero(w_hit_rounded) :
        w_hit_rounded;
    w_hit_bits = fp32_of(w_hit_flushed);
    if (w_hit == 0.0 && w_hit_error == 0.0) w_hit_bits = 32'h0;
    detail = last_detail;
    detail.w_hit_value = w_hit;
    if (req.secondary) begin
      rsp.w_out = w_hit_bits;
      rsp.gamma_out = outgoing_gamma(req, rec_words, e1, e2, d, w_hit_flushed, detail);
    end

    low_code = code_of(regs.lod_min) < code_of(regs.lod_max) ? code_of(regs.lod_min) :
        code_of(regs.lod_max);

    // Both areas are rounded once to 24 bits, and one below 2^-126 counts as zero.
    area_rounded = wide_round(area_exact, 2 * UnitExponent, 24, area_rest);
    if (world_zero) begin
      rsp.status = KrlStWorldDegen;
      rsp.lod = regs.lod_max;
    end else if (magnitude(area_rounded) < pow2(-126)) begin
      rsp.status = KrlStUvDegen;
      rsp.lod = krl_lod_t'(low_code);
    end else if (w_hit_bits[30:0] == 0) begin
      // The cone is at its focus, so λ is minus infinity.
      rsp.status = KrlStOk;
      rsp.lod = krl_lod_t'(low_code);
      minor_code = low_code;
      detail.lod_fixed = 1'b1;
      detail.minor_fixed = 1'b1;
      last_lod_exact = $bitstoreal(64'hfff0_0000_0000_0000);
      last_lod_minor_exact = last_lod_exact;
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
      detail.lod_fixed = code_fixed(x, regs);
      last_lod_exact = x;
      last_lod_valid = 1'b1;

      // The minor axis keeps the n.d term, down to 16:1
      x_minor = x + (nd > real'(MinorLimit) ? nd : real'(MinorLimit));
      minor_code = clamp_code(round_code(x_minor), regs);
      detail.minor_fixed = code_fixed(x_minor, regs);
      last_lod_minor_exact = x_minor;

      // Accuracy range, areas taken as triangle areas
      n_dot_d = magnitude(cd) / $sqrt(cc * dd);
      in_range_geometry = magnitude(w_hit) >= pow2(-20) && magnitude(w_hit) <= pow2(10) &&
          n_dot_d >= pow2(-10) && $sqrt(cc) / 2.0 >= pow2(-30) && $sqrt(cc) / 2.0 <= pow2(20) &&
          magnitude(area_uv) / 2.0 >= pow2(-30) && magnitude(area_uv) / 2.0 <= pow2(20);
      last_in_range = in_range_geometry && x > lod_to_real(regs.lod_min) &&
          x < lod_to_real(regs.lod_max);
      detail.minor_in_range = in_range_geometry && x_minor > lod_to_real(regs.lod_min) &&
          x_minor < lod_to_real(regs.lod_max);
      detail.minor_value = x_minor;
    end

    // Anisotropic footprint
    rsp.lod_minor = rsp.lod;
    if (en_aniso) begin
      if (rsp.status == KrlStOk) begin
        rsp.lod_minor = krl_lod_t'(minor_code);
        major_axis(scaled_req, rec_words, uv, face, detail);
      end else begin
        detail.axis_fixed = 1'b1;
        detail.axis_u = 1.0;
        detail.axis_v = 0.0;
      end
      rsp.axis_u   = AxisW'($rtoi($floor(detail.axis_u * real'(AxisOne) + 0.5)));
      rsp.axis_v   = AxisW'($rtoi($floor(detail.axis_v * real'(AxisOne) + 0.5)));
      last_axis[0] = detail.axis_u;
      last_axis[1] = detail.axis_v;
    end

    detail.out_of_range = beyond_fp32(scaled_req, rec_words, e1, e2, c, cc, cd, area_uv,
                                      w_hit_rounded, w_hit_flushed, rsp.status);
    for (int kind = 0; kind < NumRangeKinds; kind++) range_hits[kind] += detail.out_of_range[kind];
    predicted_status[rsp.status]++;
    last_detail = detail;
    return rsp;
  endfunction

  // A value leaves the FP32 range when, rounded to 24 bits, it is not zero and lies below 2^-126
  // or at or above 2^128.
  static function automatic bit outside_fp32(real value);
    real rounded;
    rounded = magnitude(round_to_xf(value, 0.0));
    return rounded != 0.0 && (rounded < pow2(-126) || rounded >= pow2(128));
  endfunction

  // Intermediates of this hit that leave the FP32 range, among those the build computes. cd,
  // B1, B2 and the image are taken with d scaled as the block scales it.
  function automatic bit [NumRangeKinds-1:0] beyond_fp32(
      krl_hit_req_t req, logic [31:0] rec_words[16], real e1[3], real e2[3], real c[3], real cc,
      real cd, real area_uv, real w_hit, real w_hit_flushed, krl_status_e status);
    bit [NumRangeKinds-1:0] kinds;
    real uv[6], denominator, factor, weights[2], image[2];
    kinds = '0;
    for (int axis = 0; axis < 3; axis++) begin
      kinds[RangeCross] |= outside_fp32(c[axis]);
      kinds[RangeEdgeLow] |= edge_low_below_fp32(
          req.pos[1][axis], req.pos[0][axis]
      ) || edge_low_below_fp32(
          req.pos[2][axis], req.pos[0][axis]
      );
    end
    for (int k = 2; k < 6; k++)
    kinds[RangeEdgeLow] |= edge_low_below_fp32(rec_words[k], rec_words[k%2]);
    kinds[RangeCrossSquared] = outside_fp32(cc);
    kinds[RangeCrossDotDir] = outside_fp32(cd * pow2(127 - largest_exponent(req.dir)));
    kinds[RangeAreaUv] = outside_fp32(area_uv);
    kinds[RangeWidthAtHit] = outside_fp32(w_hit);

    // D/2 and its reciprocal, 2·w_hit/D and its products with q1 and q2
    if (en_curvature && req.secondary) begin
      denominator = 0.0;
      for (int axis = 0; axis < 3; axis++)
      denominator += e1[axis] * e1[axis] + e2[axis] * e2[axis] +
          (e2[axis] - e1[axis]) * (e2[axis] - e1[axis]);
      if (denominator != 0.0)
        kinds[RangeCurvatureSum] = outside_fp32(
            denominator / 2.0
        ) || outside_fp32(
            2.0 / denominator
        );
      if (denominator != 0.0 && w_hit_flushed != 0.0) begin
        factor = 2.0 * w_hit_flushed / denominator;
        kinds[RangeCurvatureFactor] = outside_fp32(factor);
        for (int axis = 0; axis < 3; axis++) begin
          real scaled_q[2];
          scaled_q[0] = factor * (2.0 * e1[axis] - e2[axis]);
          scaled_q[1] = factor * (2.0 * e2[axis] - e1[axis]);
          foreach (scaled_q[j]) begin
            kinds[RangeCurvatureProduct] |= outside_fp32(scaled_q[j]);
            for (int k = 0; k < 3; k++)
            kinds[RangeNormalProduct] |= outside_fp32(
                real'(integer_normal(rec_words[6+k], axis)) * scaled_q[j]
            );
          end
        end
      end
    end

    if (en_aniso && status == KrlStOk) begin
      for (int i = 0; i < 6; i++) uv[i] = to_real(rec_words[i]);
      axis_weights(req, uv, weights, image);
      kinds[RangeAxisWeight] = outside_fp32(weights[0]) || outside_fp32(weights[1]);
      kinds[RangeAxisImage]  = outside_fp32(image[0]) || outside_fp32(image[1]);
    end
    return kinds;
  endfunction

  // One component of an octahedral normal before normalization, in units of 1/32767
  static function automatic int integer_normal(logic [31:0] word, int axis);
    int x, y, z;
    x = int'($signed(word[15:0]));
    y = int'($signed(word[31:16]));
    if (x < -32767) x = -32767;
    if (y < -32767) y = -32767;
    z = 32767 - (x < 0 ? -x : x) - (y < 0 ? -y : y);
    if (z < 0) begin
      int folded_x = (32767 - (y < 0 ? -y : y)) * (x >= 0 ? 1 : -1);
      y = (32767 - (x < 0 ? -x : x)) * (y >= 0 ? 1 : -1);
      x = folded_x;
    end
    return axis == 0 ? x : axis == 1 ? y : z;
  endfunction

  static function automatic string range_kind_name(int kind);
    string names[NumRangeKinds] = '{
        "c",
        "cc",
        "cd",
        "A_uv",
        "w_hit",
        "D",
        "F",
        "F*q",
        "m*F*q",
        "B",
        "image",
        "edge lo"
    };
    return names[kind];
  endfunction

  // Names of the kinds set in a report, separated by spaces
  static function automatic string range_kind_list(bit [NumRangeKinds-1:0] kinds);
    string list = "";
    for (int kind = 0; kind < NumRangeKinds; kind++)
    if (kinds[kind]) list = {list, list == "" ? "" : " ", range_kind_name(kind)};
    return list;
  endfunction

  // γ + 2·κ·w_hit, with the tolerance it is checked to
  function automatic logic [31:0] outgoing_gamma(krl_hit_req_t req, logic [31:0] rec_words[16],
                                                 real e1[3], real e2[3], real d[3], real w_hit,
                                                 inout detail_t detail);
    real normal[3][3], delta1[3], delta2[3], q1[3], q2[3], side_sum[3];
    real numerator, denominator, kappa0, kappa, spread, side, gamma;

    detail.gamma_exact = 1'b1;
    last_kappa = 0.0;
    if (!en_curvature) return flush(req.gamma);

    for (int k = 0; k < 3; k++) oct_decode(rec_words[6+k], normal[k]);
    for (int axis = 0; axis < 3; axis++) begin
      delta1[axis] = normal[1][axis] - normal[0][axis];
      delta2[axis] = normal[2][axis] - normal[0][axis];
      q1[axis] = 2.0 * e1[axis] - e2[axis];
      q2[axis] = 2.0 * e2[axis] - e1[axis];
      side_sum[axis] = normal[0][axis] + normal[1][axis] + normal[2][axis];
    end
    numerator = 0.0;
    denominator = 0.0;
    side = 0.0;
    for (int axis = 0; axis < 3; axis++) begin
      numerator += delta1[axis] * q1[axis] + delta2[axis] * q2[axis];
      denominator += e1[axis] * e1[axis] + e2[axis] * e2[axis] +
          (e2[axis] - e1[axis]) * (e2[axis] - e1[axis]);
      side += side_sum[axis] * d[axis];
    end
    kappa0 = denominator == 0.0 ? 0.0 : numerator / denominator;
    kappa = side > 0.0 ? -kappa0 : kappa0;
    last_kappa = kappa;

    // Equal encodings and a zero D leave κ exactly zero, so γ passes through untouched.
    if ((rec_words[6] == rec_words[7] && rec_words[7] == rec_words[8]) || denominator == 0.0)
      return flush(req.gamma);

    gamma = to_real(req.gamma);
    spread = (norm3(delta1) * norm3(q1) + norm3(delta2) * norm3(q2)) / denominator;
    detail.gamma_exact = 1'b0;
    detail.gamma_value = gamma + 2.0 * kappa * w_hit;
    detail.gamma_flipped = gamma - 2.0 * kappa * w_hit;
    detail.gamma_bound = pow2(-16) * (magnitude(gamma) + 2.0 * magnitude(w_hit) * spread) +
        pow2(-126);

    // The side rule is taken as undecided within 2^-16 of the sum's scale, so either sign passes.
    detail.side_ambiguous = magnitude(side) <=
        pow2(-16) * (norm3(normal[0]) + norm3(normal[1]) + norm3(normal[2])) * norm3(d);
    return round_to_fp32(detail.gamma_value, 0.0);
  endfunction

  // B1, B2 and the image of d projected in plain float64, with d scaled by a power of two so
  // that its largest component lies in [1, 2)
  static function automatic void axis_weights(krl_hit_req_t req, real uv[6], output real weights[2],
                                              output real image[2]);
    real e1[3], e2[3], d[3], de1, de2, e11, e22, e12;
    int largest;
    largest = largest_exponent(req.dir);
    for (int axis = 0; axis < 3; axis++) begin
      e1[axis] = to_real(req.pos[1][axis]) - to_real(req.pos[0][axis]);
      e2[axis] = to_real(req.pos[2][axis]) - to_real(req.pos[0][axis]);
      d[axis]  = to_real(req.dir[axis]) * pow2(127 - largest);
    end
    de1 = d[0] * e1[0] + d[1] * e1[1] + d[2] * e1[2];
    de2 = d[0] * e2[0] + d[1] * e2[1] + d[2] * e2[2];
    e11 = e1[0] * e1[0] + e1[1] * e1[1] + e1[2] * e1[2];
    e22 = e2[0] * e2[0] + e2[1] * e2[1] + e2[2] * e2[2];
    e12 = e1[0] * e2[0] + e1[1] * e2[1] + e1[2] * e2[2];
    weights[0] = de1 * e22 - de2 * e12;
    weights[1] = de2 * e11 - de1 * e12;
    image[0] = (uv[2] - uv[0]) * weights[0] + (uv[4] - uv[0]) * weights[1];
    image[1] = (uv[3] - uv[1]) * weights[0] + (uv[5] - uv[1]) * weights[1];
  endfunction

  // The interface's axis formula in plain float64. Components are left at zero when the image is
  // zero or leaves the float64 range.
  static function automatic bit axis_float64(krl_hit_req_t req, real uv[6], output real axis_u,
                                             output real axis_v);
    real weights[2], image[2], scale, length;
    axis_weights(req, uv, weights, image);
    axis_u = 0.0;
    axis_v = 0.0;
    scale  = magnitude(image[0]) > magnitude(image[1]) ? magnitude(image[0]) : magnitude(image[1]);
    if (!(scale > 0.0) || scale > $bitstoreal(64'h7fef_ffff_ffff_ffff)) return 1'b0;
    length = $sqrt((image[0] / scale) ** 2 + (image[1] / scale) ** 2);
    axis_u = image[0] / scale / length;
    axis_v = image[1] / scale / length;
    return 1'b1;
  endfunction

  // UV image of d projected onto the plane, as a unit vector. The image is exact and rounded
  // once to float64 before it is normalized, so the axis stands for the exact one to about 2^-52.
  function automatic void major_axis(krl_hit_req_t req, logic [31:0] rec_words[16], real uv[6],
                                     dd_t face[3], inout detail_t detail);
    dd_t dir[3], perpendicular[3];
    real image[2];
    bit image_zero;
    real image_u, image_v, perpendicular_norm, face_norm, dir_norm, scale, length, dir_scale;

    // d is scaled by a power of two to keep the low parts of the products above the float64
    // normal range.
    dir_scale = pow2(127 - largest_exponent(req.dir));
    for (int axis = 0; axis < 3; axis++) dir[axis] = dd_of(to_real(req.dir[axis]) * dir_scale);
    dd_cross(face, dir, perpendicular);
    perpendicular_norm = $sqrt(perpendicular[0].hi * perpendicular[0].hi +
                               perpendicular[1].hi * perpendicular[1].hi +
                               perpendicular[2].hi * perpendicular[2].hi);
    face_norm = $sqrt(face[0].hi * face[0].hi + face[1].hi * face[1].hi + face[2].hi * face[2].hi);
    dir_norm = $sqrt(dir[0].hi * dir[0].hi + dir[1].hi * dir[1].hi + dir[2].hi * dir[2].hi);

    exact_axis_image(req, rec_words, image, image_zero);
    if (image_zero) begin
      detail.axis_fixed = 1'b1;
      detail.axis_u = 1.0;
      detail.axis_v = 0.0;
      return;
    end
    image_u = image[0];
    image_v = image[1];
    scale = magnitude(image_u) > magnitude(image_v) ? magnitude(image_u) : magnitude(image_v);
    length = $sqrt((image_u / scale) ** 2 + (image_v / scale) ** 2);
    detail.axis_u = image_u / scale / length;
    detail.axis_v = image_v / scale / length;

    // Components are held to the exact value only where a float64 evaluation comes within 2^-12
    // of it.
    detail.axis_float64_close = axis_float64(req, uv, detail.axis_float64_u, detail.axis_float64_v)
        && magnitude(detail.axis_float64_u - detail.axis_u) <= pow2(-12) &&
        magnitude(detail.axis_float64_v - detail.axis_v) <= pow2(-12);
    detail.axis_components = perpendicular_norm >= pow2(-10) * face_norm * dir_norm &&
        detail.axis_float64_close;
  endfunction

  // An FP32 rounding of some value within bound of value overflows to the infinity of this sign
  static function automatic bit overflow_reached(logic negative, real value, real bound);
    real threshold;
    threshold = pow2(128) - pow2(103);
    return negative ? bound - value >= threshold : value + bound >= threshold;
  endfunction

  // Within one FP32 ulp of the rounded width. A width past 2^128 has no neighbour within an ulp
  // but infinity.
  static function automatic bit w_out_close(logic [31:0] expected, logic [31:0] seen, real w_hit);
    if (is_inf(expected) && magnitude(w_hit) >= pow2(128)) return seen == expected;
    return fp32_close(expected, seen);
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

  static function automatic int axis_code(logic [AxisW-1:0] value);
    return int'($signed(value));
  endfunction

  // Fields whose check needs the float64 values of one prediction
  function automatic string compare_detail(detail_t detail, krl_hit_rsp_t expected,
                                           krl_hit_rsp_t seen);
    real gamma_seen, error, flipped_error, axis_u, axis_v, length;
    if (expected.gamma_out != seen.gamma_out && !detail.gamma_exact) begin
      gamma_seen = to_real(seen.gamma_out);
      error = magnitude(gamma_seen - detail.gamma_value);
      flipped_error = magnitude(gamma_seen - detail.gamma_flipped);
      if (is_inf(seen.gamma_out)) begin
        error = overflow_reached(seen.gamma_out[31], detail.gamma_value, detail.gamma_bound) ? 0.0 :
            error;
        flipped_error = overflow_reached(seen.gamma_out[31], detail.gamma_flipped,
                                         detail.gamma_bound) ? 0.0 : flipped_error;
      end
      if (is_nan(
              seen.gamma_out
          ) || (seen.gamma_out[30:23] == 0 && seen.gamma_out[22:0] != 0) ||
              !(error <= detail.gamma_bound ||
                (detail.side_ambiguous && flipped_error <= detail.gamma_bound)))
        return $sformatf(
            "gamma_out 0x%h (%g), expected %g within %g",
            seen.gamma_out,
            gamma_seen,
            detail.gamma_value,
            detail.gamma_bound
        );
    end else if (expected.gamma_out != seen.gamma_out) begin
      return $sformatf("gamma_out 0x%h, expected exactly 0x%h", seen.gamma_out, expected.gamma_out);
    end

    if (!en_aniso) begin
      if (seen.axis_u != 0 || seen.axis_v != 0)
        return $sformatf(
            "axis (0x%h, 0x%h) in a build without the feature", seen.axis_u, seen.axis_v
        );
      return "";
    end
    if (detail.axis_fixed) begin
      if (seen.axis_u != expected.axis_u || seen.axis_v != expected.axis_v)
        return $sformatf(
            "axis (0x%h, 0x%h), expected exactly (0x%h, 0x%h)",
            seen.axis_u,
            seen.axis_v,
            expected.axis_u,
            expected.axis_v
        );
      return "";
    end
    axis_u = real'(axis_code(seen.axis_u)) / real'(AxisOne);
    axis_v = real'(axis_code(seen.axis_v)) / real'(AxisOne);
    length = $sqrt(axis_u * axis_u + axis_v * axis_v);
    if (magnitude(length - 1.0) > pow2(-10))
      return $sformatf("axis (0x%h, 0x%h) has length %.6f", seen.axis_u, seen.axis_v, length);
    if (detail.axis_components && (magnitude(
            axis_u - detail.axis_u
        ) > pow2(
            -10
        ) || magnitude(
            axis_v - detail.axis_v
        ) > pow2(
            -10
        )))
      return $sformatf(
          "axis (%.6f, %.6f), expected (%.6f, %.6f) within 2^-10",
          axis_u,
          axis_v,
          detail.axis_u,
          detail.axis_v
      );
    return "";
  endfunction

  // Counts the checks made on a response that matched, and its λ_minor statistics
  function automatic void count_detail(detail_t detail, krl_hit_rsp_t expected, krl_hit_rsp_t seen);
    krl_hit_rsp_t expected_minor, seen_minor;
    if (!detail.gamma_exact) begin
      gamma_bound_checks++;
      if (detail.side_ambiguous) side_ambiguous_checks++;
    end else if (en_curvature && detail.req.secondary) begin
      gamma_exact_checks++;
    end
    if (!en_aniso) return;
    if (detail.axis_fixed) axis_fixed_checks++;
    else axis_length_checks++;
    if (!detail.axis_fixed && detail.axis_components) axis_component_checks++;
    if (!detail.axis_fixed && !detail.axis_float64_close) axis_float64_far++;
    if (expected.status != KrlStOk) return;
    minor_checks++;
    if (minor_accuracy != null && detail.minor_in_range) begin
      expected_minor = expected;
      expected_minor.lod = expected.lod_minor;
      seen_minor = seen;
      seen_minor.lod = seen.lod_minor;
      minor_accuracy.set_regs(detail.regs);
      minor_accuracy.record(detail.req, expected_minor, seen_minor, detail.minor_value);
    end
  endfunction

  // Against the last prediction, for callers that check it at once
  function automatic string compare(krl_hit_rsp_t expected, krl_hit_rsp_t seen);
    return compare_hit(last_detail, expected, seen);
  endfunction

  function automatic string compare_hit(detail_t detail, krl_hit_rsp_t expected,
                                        krl_hit_rsp_t seen);
    int expected_lod, seen_lod, expected_minor, seen_minor;
    string reason;
    expected_lod = code_of(expected.lod);
    seen_lod = code_of(seen.lod);
    expected_minor = code_of(expected.lod_minor);
    seen_minor = code_of(seen.lod_minor);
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
    if (expected.status == KrlStOk && !detail.lod_fixed) begin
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

    // λ_minor follows the λ rules, and equals λ without the feature
    if (!en_aniso) begin
      if (seen.lod_minor != seen.lod)
        return $sformatf(
            "lod_minor %.6f differs from lod %.6f",
            lod_to_real(
                seen.lod_minor
            ),
            lod_to_real(
                seen.lod
            )
        );
    end else if (expected.status == KrlStOk && !detail.minor_fixed) begin
      if (seen_minor - expected_minor > LodTolerance || expected_minor - seen_minor > LodTolerance)
        return $sformatf(
            "lod_minor %.6f, expected %.6f within 1/16",
            real'(seen_minor) / 256.0,
            real'(expected_minor) / 256.0
        );
    end else if (seen_minor != expected_minor) begin
      return $sformatf(
          "lod_minor %.6f, expected exactly %.6f",
          real'(seen_minor) / 256.0,
          real'(expected_minor) / 256.0
      );
    end

    if (!w_out_close(expected.w_out, seen.w_out, detail.w_hit_value))
      return $sformatf("w_out 0x%h, expected 0x%h within 1 ulp", seen.w_out, expected.w_out);

    // Bit-exact axis and γ_out unless the prediction says otherwise
    if (status_is_error(expected.status)) begin
      if (seen.axis_u != expected.axis_u || seen.axis_v != expected.axis_v)
        return $sformatf(
            "axis (0x%h, 0x%h), expected (0x%h, 0x%h)",
            seen.axis_u,
            seen.axis_v,
            expected.axis_u,
            expected.axis_v
        );
      if (seen.gamma_out != expected.gamma_out)
        return $sformatf("gamma_out 0x%h, expected 0x%h", seen.gamma_out, expected.gamma_out);
      return "";
    end

    reason = compare_detail(detail, expected, seen);
    if (reason == "") begin
      count_detail(detail, expected, seen);
      if (expected.status == KrlStOk && detail.lod_fixed) lod_fixed_checks++;
      if (expected.status == KrlStOk && detail.minor_fixed && en_aniso) minor_fixed_checks++;
    end
    return reason;
  endfunction

  function automatic void report_checks();
    $display("model: features aniso %0d curvature %0d", en_aniso, en_curvature);
    $display("model: gamma_out %0d exact and %0d bounded checks, %0d with the side undecided",
             gamma_exact_checks, gamma_bound_checks, side_ambiguous_checks);
    $display("model: lod_minor %0d checks, axis %0d fixed, %0d length and %0d component checks",
             minor_checks, axis_fixed_checks, axis_length_checks, axis_component_checks);
    $display("model: %0d axes whose float64 evaluation is more than 2^-12 from the exact one",
             axis_float64_far);
    $display("model: lod %0d and lod_minor %0d checked for their exact code", lod_fixed_checks,
             minor_fixed_checks);
    $display("model: predicted hits with an intermediate beyond the FP32 range:%s", range_counts());
  endfunction

  function automatic string range_counts();
    string counts = "";
    for (int kind = 0; kind < NumRangeKinds; kind++)
    counts = {counts, $sformatf(" %s %0d", range_kind_name(kind), range_hits[kind])};
    return counts;
  endfunction

endclass
