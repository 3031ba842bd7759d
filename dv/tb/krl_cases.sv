// Directed numeric hit cases
class krl_cases;

  localparam int unsigned NumFields = 15;
  localparam int unsigned NumNamed = 51;
  localparam int unsigned NumCases = NumNamed + 3 * NumFields;

  // Exact FP32 encoding of a value the case needs, stopping on any value FP32 cannot hold
  static function logic [31:0] f32(real value);
    logic [63:0] bits;
    int exponent;
    bits = $realtobits(value);
    if (bits[62:0] == 0) return {bits[63], 31'h0};
    exponent = int'(bits[62:52]) - 1023;
    if (exponent < -126 || exponent > 127 || bits[28:0] != 0)
      $fatal(1, "krl_cases: %g is not an FP32 normal", value);
    return {bits[63], 8'(exponent + 127), bits[51:29]};
  endfunction

  static function real pow2(int exponent);
    return $bitstoreal({1'b0, 11'(exponent + 1023), 52'h0});
  endfunction

  static function string field_name(int unsigned field);
    string axes[3] = '{"x", "y", "z"};
    if (field == 0) return "w";
    if (field == 1) return "gamma";
    if (field == 2) return "t";
    if (field < 6) return {"dir_", axes[field-3]};
    return $sformatf("p%0d_%s", (field - 6) / 3, axes[(field-6)%3]);
  endfunction

  static function void set_field(inout krl_hit_req_t req, input int unsigned field,
                                 input logic [31:0] bits);
    if (field == 0) req.w = bits;
    else if (field == 1) req.gamma = bits;
    else if (field == 2) req.t = bits;
    else if (field < 6) req.dir[field-3] = bits;
    else req.pos[(field-6)/3][(field-6)%3] = bits;
  endfunction

  static function void set_vertex(inout krl_hit_req_t req, input int vertex, input real x,
                                  input real y, input real z);
    req.pos[vertex][0] = f32(x);
    req.pos[vertex][1] = f32(y);
    req.pos[vertex][2] = f32(z);
  endfunction

  static function void set_dir(inout krl_hit_req_t req, input real x, input real y, input real z);
    req.dir[0] = f32(x);
    req.dir[1] = f32(y);
    req.dir[2] = f32(z);
  endfunction

  static function void set_cone(inout krl_hit_req_t req, input real w, input real gamma,
                                input real t);
    req.w = f32(w);
    req.gamma = f32(gamma);
    req.t = f32(t);
  endfunction

  static function void set_uv(ref logic [31:0] rec_words[16], input real u0, input real v0,
                              input real u1, input real v1, input real u2, input real v2);
    rec_words[0] = f32(u0);
    rec_words[1] = f32(v0);
    rec_words[2] = f32(u1);
    rec_words[3] = f32(v1);
    rec_words[4] = f32(u2);
    rec_words[5] = f32(v2);
  endfunction

  // Octahedral encoding with the smallest angle to n after decoding, from the four codes around it
  static function logic [31:0] oct_encode(real x, real y, real z);
    real sum, ox, oy, length, normal[3], cosine, best_cosine;
    int base_x, base_y, code_x, code_y;
    logic [31:0] word, best;
    sum = (x < 0 ? -x : x) + (y < 0 ? -y : y) + (z < 0 ? -z : z);
    length = $sqrt(x * x + y * y + z * z);
    ox = x / sum;
    oy = y / sum;
    if (z < 0.0) begin
      ox = (1.0 - (y < 0 ? -y : y) / sum) * (x >= 0.0 ? 1.0 : -1.0);
      oy = (1.0 - (x < 0 ? -x : x) / sum) * (y >= 0.0 ? 1.0 : -1.0);
    end
    base_x = $rtoi($floor(ox * 32767.0));
    base_y = $rtoi($floor(oy * 32767.0));
    best_cosine = -2.0;
    best = '0;
    for (int step_x = 0; step_x < 2; step_x++) begin
      for (int step_y = 0; step_y < 2; step_y++) begin
        code_x = base_x + step_x;
        code_y = base_y + step_y;
        if (code_x > 32767) code_x = 32767;
        if (code_y > 32767) code_y = 32767;
        if (code_x < -32767) code_x = -32767;
        if (code_y < -32767) code_y = -32767;
        word = {16'(code_y), 16'(code_x)};
        krl_ref_model::oct_decode(word, normal);
        cosine = (normal[0] * x + normal[1] * y + normal[2] * z) / length;
        if (cosine > best_cosine) begin
          best_cosine = cosine;
          best = word;
        end
      end
    end
    return best;
  endfunction

  static function void set_normals(ref logic [31:0] rec_words[16], input logic [31:0] n0,
                                   input logic [31:0] n1, input logic [31:0] n2);
    rec_words[6] = n0;
    rec_words[7] = n1;
    rec_words[8] = n2;
  endfunction

  // Triangle on the sphere of radius 2 about the origin, one octant wide, with normals p/2
  static function void octant(inout krl_hit_req_t req, ref logic [31:0] rec_words[16],
                              input real sign);
    set_vertex(req, 0, 2.0 * sign, 0.0, 0.0);
    set_vertex(req, 1, 0.0, 2.0 * sign, 0.0);
    set_vertex(req, 2, 0.0, 0.0, 2.0 * sign);
    set_normals(rec_words, oct_encode(sign, 0.0, 0.0), oct_encode(0.0, sign, 0.0), oct_encode(
                0.0, 0.0, sign));
    set_uv(rec_words, 0.0, 0.0, 0.5, 0.0, 0.0, 0.5);
  endfunction

  // Flat mirror far from the origin, every normal (1, -1, 0)/sqrt(2)
  static function void far_mirror(inout krl_hit_req_t req, ref logic [31:0] rec_words[16]);
    real s = pow2(-6) + pow2(-14);
    logic [31:0] normal = oct_encode(1.0, -1.0, 0.0);
    set_vertex(req, 0, 1000.0, 0.0, 0.0);
    set_vertex(req, 1, 1000.0 + s, s, 0.0);
    set_vertex(req, 2, 1000.0, 0.0, pow2(-6));
    set_normals(rec_words, normal, normal, normal);
    set_uv(rec_words, 0.0, 0.0, 1.0, 0.0, 0.0, 1.0);
  endfunction

  // Generic triangle that stays non-degenerate when any one input is flushed to zero
  static function void base(input int unsigned index, output krl_hit_req_t req,
                            output logic [31:0] rec_words[16], output logic [31:0] desc_words[8]);
    req = '0;
    req.warp = index[4:0];
    req.lane = index[9:5];
    req.secondary = 1'b1;
    req.tex_id = 16'(index);
    req.rec_addr = 48'(index) << RecordAlignW;
    set_cone(req, pow2(-10), pow2(-8), 3.5);
    set_dir(req, 0.125, -0.25, -1.0);
    set_vertex(req, 0, 0.25, -0.5, 1.0);
    set_vertex(req, 1, 1.5, 0.75, 1.25);
    set_vertex(req, 2, -0.5, 1.0, 0.5);
    foreach (rec_words[i]) rec_words[i] = '0;
    set_uv(rec_words, 0.125, 0.25, 0.875, 0.125, 0.5, 0.75);
    foreach (desc_words[i]) desc_words[i] = '0;
    desc_words[0] = {16'd255, 16'd511};
  endfunction

  // Right triangle with legs a along x and b along y, seen head-on, unit UV legs
  static function void right_triangle(inout krl_hit_req_t req, ref logic [31:0] rec_words[16],
                                      input real a, input real b);
    set_vertex(req, 0, 0.0, 0.0, 0.0);
    set_vertex(req, 1, a, 0.0, 0.0);
    set_vertex(req, 2, 0.0, b, 0.0);
    set_dir(req, 0.0, 0.0, 1.0);
    set_uv(rec_words, 0.0, 0.0, 1.0, 0.0, 0.0, 1.0);
  endfunction

  // Sliver along the space diagonal, height 2^-k over a base of length sqrt(3)
  static function void diagonal_sliver(inout krl_hit_req_t req, input int k);
    set_vertex(req, 0, 0.75, -0.375, 0.1875);
    set_vertex(req, 1, 1.75, 0.625, 1.1875);
    set_vertex(req, 2, 1.25, 0.125, 0.6875 + pow2(-k));
    set_dir(req, 1.0, 0.0, 0.0);
  endfunction

  static function int unsigned count();
    return NumCases;
  endfunction

  static function string name(int unsigned index);
    string case_name;
    krl_hit_req_t req;
    logic [31:0] rec_words[16];
    logic [31:0] desc_words[8];
    krl_status_e status;
    build(index, case_name, req, rec_words, desc_words, status);
    return case_name;
  endfunction

  // Status the case is built to produce, for checking the model itself
  static function krl_status_e intended_status(int unsigned index);
    string case_name;
    krl_hit_req_t req;
    logic [31:0] rec_words[16];
    logic [31:0] desc_words[8];
    krl_status_e status;
    build(index, case_name, req, rec_words, desc_words, status);
    return status;
  endfunction

  static function void fill(input int unsigned index, output string case_name,
                            output krl_hit_req_t req, output logic [31:0] rec_words[16],
                            output logic [31:0] desc_words[8]);
    krl_status_e status;
    build(index, case_name, req, rec_words, desc_words, status);
  endfunction

  static function void build(input int unsigned index, output string case_name,
                             output krl_hit_req_t req, output logic [31:0] rec_words[16],
                             output logic [31:0] desc_words[8], output krl_status_e status);
    int unsigned field, kind;
    logic [31:0] nan_codes[4] = '{32'h7fc0_0000, 32'hffc0_0000, 32'h7f80_0001, 32'h7fff_ffff};
    logic [31:0] denormal_codes[3] = '{32'h0000_0001, 32'h807f_ffff, 32'h0040_0000};

    // No rational c and d give |n.d| = 2^-10 exactly, because |c x d|^2 would have to be
    // (c.d)^2 (2^20 - 1), which is not a sum of three squares. The grazing pair therefore
    // straddles it, with dx on either side of sqrt(2^20 - 1) and d = (dx, 0, 1).
    real graze_inside = 1023.99945068359375;
    real graze_outside = 1023.999511718750;

    base(index, req, rec_words, desc_words);
    status = KrlStOk;

    if (index >= NumNamed) begin
      kind  = (index - NumNamed) / NumFields;
      field = (index - NumNamed) % NumFields;
      case (kind)
        0: begin
          case_name = {"nan_", field_name(field)};
          set_field(req, field, nan_codes[field%4]);
          status = KrlStErrNan;
        end
        1: begin
          case_name = {"inf_", field_name(field)};
          set_field(req, field, field[0] ? 32'hff80_0000 : 32'h7f80_0000);
          status = KrlStErrInf;
        end
        default: begin
          case_name = {"denormal_", field_name(field)};
          set_field(req, field, denormal_codes[field%3]);
        end
      endcase
      return;
    end

    case (index)
      0: case_name = "generic";
      1: begin
        // Plain FP32 edges put λ off by 0.35 here.
        case_name = "thin_triangle";
        set_vertex(req, 0, -3.0 * pow2(-26), 0.0, 0.0);
        set_vertex(req, 1, 1.0, 1.0, 0.0);
        set_vertex(req, 2, 0.5, 0.5 + pow2(-23), 0.0);
        set_dir(req, 0.0, 0.0, 1.0);
        set_cone(req, pow2(-12), 0.0, 1.0);
        set_uv(rec_words, 0.0, 0.0, 1.0, 0.0, 0.0, 1.0);
        desc_words[0] = '0;
      end
      2: begin
        case_name = "sliver_axis_aspect_2e8";
        right_triangle(req, rec_words, 1.0, pow2(-8));
      end
      3: begin
        case_name = "sliver_axis_aspect_2e16";
        right_triangle(req, rec_words, 1.0, pow2(-16));
      end
      4: begin
        case_name = "sliver_axis_aspect_2e24";
        right_triangle(req, rec_words, 1.0, pow2(-24));
        set_vertex(req, 0, 0.75, 0.25, 0.0);
        set_vertex(req, 1, 1.75, 0.25, 0.0);
        set_vertex(req, 2, 0.75, 0.25 + pow2(-24), 0.0);
      end
      5: begin
        case_name = "sliver_diagonal_aspect_2e8";
        diagonal_sliver(req, 8);
      end
      6: begin
        case_name = "sliver_diagonal_aspect_2e16";
        diagonal_sliver(req, 16);
      end
      7: begin
        case_name = "sliver_diagonal_aspect_2e24";
        diagonal_sliver(req, 24);
      end
      8: begin
        case_name = "grazing_at_clamp";
        right_triangle(req, rec_words, 1.0, 1.0);
        set_dir(req, graze_inside, 0.0, 1.0);
      end
      9: begin
        case_name = "grazing_past_clamp";
        right_triangle(req, rec_words, 1.0, 1.0);
        set_dir(req, graze_outside, 0.0, 1.0);
      end
      10: begin
        case_name = "grazing_below_clamp";
        right_triangle(req, rec_words, 1.0, 1.0);
        set_dir(req, 4096.0, 0.0, 1.0);
      end
      11: begin
        case_name = "ray_in_plane";
        right_triangle(req, rec_words, 1.0, 1.0);
        set_dir(req, 1.0, 2.0, 0.0);
      end
      12: begin
        case_name = "world_collinear";
        set_vertex(req, 0, 0.5, 0.25, -1.0);
        set_vertex(req, 1, 1.5, 2.25, 2.0);
        set_vertex(req, 2, 2.5, 4.25, 5.0);
        status = KrlStWorldDegen;
      end
      13: begin
        case_name = "world_repeated_vertex";
        set_vertex(req, 2, 0.25, -0.5, 1.0);
        status = KrlStWorldDegen;
      end
      14: begin
        // Twice the area is 2^-128, below the FP32 normal range, so it reads as zero.
        case_name = "world_area_below_fp32";
        right_triangle(req, rec_words, pow2(-64), pow2(-64));
        status = KrlStWorldDegen;
      end
      15: begin
        case_name = "uv_collinear";
        set_uv(rec_words, 0.0, 0.0, 0.5, 0.5, 1.0, 1.0);
        status = KrlStUvDegen;
      end
      16: begin
        case_name = "uv_repeated";
        set_uv(rec_words, 0.25, 0.75, 0.25, 0.75, 0.25, 0.75);
        status = KrlStUvDegen;
      end
      17: begin
        case_name = "world_and_uv_degenerate";
        set_vertex(req, 1, 0.25, -0.5, 1.0);
        set_uv(rec_words, 0.0, 0.0, 0.5, 0.5, 1.0, 1.0);
        status = KrlStWorldDegen;
      end
      18: begin
        case_name = "cone_at_focus";
        set_cone(req, 0.5, -0.25, 2.0);
      end
      19: begin
        case_name = "cone_at_focus_negative_zero";
        req.w = 32'h8000_0000;
        req.gamma = 32'h8000_0000;
        req.t = f32(1.0);
      end
      20: begin
        // w_hit is 2^-127, which flushes to zero.
        case_name = "w_hit_denormal";
        set_cone(req, 1.5 * pow2(-126), -1.0, pow2(-126));
      end
      21: begin
        case_name = "cone_before_focus";
        set_cone(req, 0.75, -0.5, 1.0);
      end
      22: begin
        case_name = "cone_past_focus";
        set_cone(req, 0.25, -0.5, 1.0);
      end
      23: begin
        case_name = "zero_dir";
        req.dir = '0;
        req.dir[1] = 32'h8000_0000;
        status = KrlStErrZeroDir;
      end
      24: begin
        case_name = "zero_dir_denormal";
        req.dir[0] = 32'h0000_0001;
        req.dir[1] = 32'h8040_0000;
        req.dir[2] = 32'h007f_ffff;
        status = KrlStErrZeroDir;
      end
      25: begin
        case_name = "nan_and_inf";
        req.w = 32'hff80_0000;
        req.pos[2][1] = 32'h7fc0_0000;
        status = KrlStErrNan;
      end
      26: begin
        case_name = "inf_and_zero_dir";
        req.t = 32'h7f80_0000;
        req.dir = '0;
        status = KrlStErrInf;
      end
      27: begin
        case_name = "zero_dir_and_bad_uv";
        req.dir = '0;
        rec_words[0] = 32'h7fc0_0000;
        status = KrlStErrZeroDir;
      end
      28: begin
        case_name = "uv_nan_u0";
        rec_words[0] = 32'h7fc0_0000;
        status = KrlStErrRecord;
      end
      29: begin
        case_name = "uv_nan_v2";
        rec_words[5] = 32'hff80_0001;
        status = KrlStErrRecord;
      end
      30: begin
        case_name = "uv_inf_u1";
        rec_words[2] = 32'hff80_0000;
        status = KrlStErrRecord;
      end
      31: begin
        case_name = "uv_nan_world_degenerate";
        set_vertex(req, 2, 0.25, -0.5, 1.0);
        rec_words[3] = 32'h7f80_0000;
        status = KrlStErrRecord;
      end
      32: begin
        case_name = "uv_denormal";
        rec_words[0] = 32'h0000_0010;
        rec_words[3] = 32'h8000_0001;
      end
      33: begin
        case_name = "lod_saturate_high";
        right_triangle(req, rec_words, pow2(-10), pow2(-10));
        set_cone(req, pow2(20), 0.0, 1.0);
        desc_words[0] = 32'hffff_ffff;
      end
      34: begin
        case_name = "lod_saturate_low";
        right_triangle(req, rec_words, pow2(10), pow2(10));
        set_uv(rec_words, 0.0, 0.0, pow2(-10), 0.0, 0.0, pow2(-10));
        set_cone(req, pow2(-30), 0.0, 1.0);
        desc_words[0] = '0;
      end
      35: begin
        case_name = "primary_ray";
        req.secondary = 1'b0;
      end
      36: begin
        case_name = "largest_texture";
        foreach (desc_words[i]) desc_words[i] = 32'hffff_ffff;
      end
      37: begin
        case_name = "flat_mirror_far_front";
        far_mirror(req, rec_words);
        set_dir(req, -1.0, 0.25, 0.125);
        set_cone(req, pow2(-6), pow2(-9), 3.0);
      end
      38: begin
        case_name = "flat_mirror_far_back";
        far_mirror(req, rec_words);
        set_dir(req, 1.0, -0.25, 0.125);
        set_cone(req, pow2(-6), -pow2(-9), 3.0);
      end
      39: begin
        // κ = +1/2, so γ_out = 2^-7 + 0.076171875 = 0.083984375
        case_name = "sphere_convex";
        octant(req, rec_words, 1.0);
        set_dir(req, -1.0, -1.0, -1.0);
        set_cone(req, pow2(-5), pow2(-7), 5.75);
      end
      40: begin
        // κ = -1/2, so γ_out = 2^-8 - 0.0703125 = -0.06640625 and the cone focuses
        case_name = "sphere_concave_focus";
        octant(req, rec_words, 1.0);
        set_dir(req, 1.0, 1.0, 1.0);
        set_cone(req, pow2(-4), pow2(-8), 2.0);
      end
      41: begin
        // The reflected cone of the case above, past its focus on the far octant
        case_name = "sphere_past_focus";
        octant(req, rec_words, -1.0);
        set_dir(req, -1.0, -1.0, -1.0);
        set_cone(req, 0.0703125, -0.06640625, 2.0);
      end
      42: begin
        case_name = "world_single_point";
        octant(req, rec_words, 1.0);
        set_vertex(req, 1, 2.0, 0.0, 0.0);
        set_vertex(req, 2, 2.0, 0.0, 0.0);
        status = KrlStWorldDegen;
      end
      43: begin
        // sqrt(255) straddled as for the n.d clamp
        case_name = "minor_ratio_inside";
        right_triangle(req, rec_words, 1.0, 1.0);
        set_dir(req, 15.96868896484375, 0.0, 1.0);
      end
      44: begin
        case_name = "minor_ratio_beyond";
        right_triangle(req, rec_words, 1.0, 1.0);
        set_dir(req, 15.96875, 0.0, 1.0);
      end
      45: begin
        case_name = "minor_ratio_far_beyond";
        right_triangle(req, rec_words, 1.0, 1.0);
        set_dir(req, 64.0, 0.0, 1.0);
      end
      46: begin
        case_name = "minor_ratio_small";
        right_triangle(req, rec_words, 1.0, 1.0);
        set_dir(req, 1.0, 0.0, 1.0);
      end
      47: begin
        case_name = "minor_saturate_high";
        right_triangle(req, rec_words, pow2(-10), pow2(-10));
        set_dir(req, 4.0, 0.0, 1.0);
        set_cone(req, pow2(20), 0.0, 1.0);
        desc_words[0] = 32'hffff_ffff;
      end
      48: begin
        // λ is about -29.99 and λ_minor about -33, below the s5.8 range
        case_name = "minor_saturate_low";
        right_triangle(req, rec_words, 1.0, 1.0);
        set_dir(req, 8.0, 0.0, 1.0);
        set_cone(req, pow2(-33), 0.0, 1.0);
        desc_words[0] = '0;
      end
      49: begin
        // d equals c, so d has no part in the plane.
        case_name = "axis_straight_on";
        set_dir(req, -1.0, 0.4375, 2.8125);
      end
      50: begin
        // d projects to (1, 1, 0), whose image is (1, 1)/sqrt(2)
        case_name = "axis_diagonal";
        right_triangle(req, rec_words, 1.0, 1.0);
        set_dir(req, 1.0, 1.0, -1.0);
      end
      default: $fatal(1, "krl_cases: no case %0d", index);
    endcase
  endfunction

endclass
