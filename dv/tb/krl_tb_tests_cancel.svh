// Directed tests of sums of products that cancel deeply: cross products and the axis weights

// Pairs (H, m) as exponents of two. With p0 = (-H, -H, 0), p1 = (3m, 2m, 0) and
// p2 = (2m, m, 0) the high-by-high and the high-by-low products of c cancel exactly, and the
// low-by-low ones leave c = (0, 0, -m^2).
localparam int unsigned CrossPairs = 9;
localparam int CrossHigh[CrossPairs] = '{127, 127, 127, 120, 120, 110, 110, 100, 100};
localparam int CrossLow[CrossPairs] = '{0, -8, -20, -6, -16, -16, -24, -26, -30};

// A hit of the two-level pattern in world space (uv_pattern clear) or in the UV values. The
// other space gets legs of m, so that λ stays inside the clamps.
function automatic word_case_t two_level_case(int pair, bit uv_pattern, bit plane_x, bit flipped);
  real high = 2.0 ** CrossHigh[pair], low = 2.0 ** CrossLow[pair];
  real p[9], uv[6];
  word_t normals[3] = '{default: '0};
  word_case_t hit_case;
  string name, kind;
  if (!uv_pattern) begin
    p  = '{-high, -high, 0.0, 3.0 * low, 2.0 * low, 0.0, 2.0 * low, low, 0.0};
    uv = '{0.0, 0.0, low, 0.0, 0.0, low};
    if (plane_x)
      for (int k = 0; k < 3; k++) begin
        real x = p[3*k], y = p[3*k+1], z = p[3*k+2];
        p[3*k]   = z;
        p[3*k+1] = x;
        p[3*k+2] = y;
      end
  end else begin
    p  = '{0.0, 0.0, 0.0, low, 0.0, 0.0, 0.0, low, 0.0};
    uv = '{-high, -high, 3.0 * low, 2.0 * low, 2.0 * low, low};
  end
  kind = "world_z";
  if (uv_pattern) kind = "uv";
  else if (plane_x) kind = "world_x";
  name = $sformatf("%s_%0d_%0d", kind, CrossHigh[pair], -CrossLow[pair]);
  if (flipped) name = {name, "_flip"};
  hit_case = real_case(name, p, '{0.25, -0.5, 0.75}, 1.0, 0.0, 1.0, uv, normals);
  if (flipped && uv_pattern) for (int i = 0; i < 6; i++) hit_case.record[i][31] ^= 1'b1;
  if (flipped && !uv_pattern) foreach (hit_case.pos[i]) hit_case.pos[i][31] ^= 1'b1;
  return hit_case;
endfunction

// The model must hold c or A_uv at -m^2 exactly, or the test would check nothing
function automatic void check_two_level_model(string name, krl_hit_item item, int pair,
                                              bit uv_pattern, bit plane_x);
  real square = 2.0 ** (2 * CrossLow[pair]), expected[3] = '{0.0, 0.0, 0.0};
  dd_t face[3];
  record_words_t record;
  memory.read_record(item.req.rec_addr, record);
  krl_ref_model::exact_cross(item.req, face);
  if (!uv_pattern) expected[plane_x?0 : 2] = -square;
  else expected[2] = square;
  for (int axis = 0; axis < 3; axis++)
  if (face[axis].hi != expected[axis] || face[axis].lo != 0.0)
    tb_error($sformatf(
             "cross_two_level: the model gives %s c[%0d] = %g, expected %g",
             name,
             axis,
             face[axis].hi,
             expected[axis]
             ));
  if (uv_pattern && krl_ref_model::exact_area_uv(record) != -square)
    tb_error($sformatf(
             "cross_two_level: the model gives %s A_uv = %g, expected %g",
             name,
             krl_ref_model::exact_area_uv(
                 record
             ),
             -square
             ));
  expect_model_status("cross_two_level", name, item, KrlStOk);
endfunction

task automatic test_cross_two_level();
  word_case_t given, built;
  string names[$];
  krl_hit_item items[$];
  knobs.hits = 0;
  start();

  // The first case as words, which the built one must reproduce
  given = words_case(
      "world_z_127_0",
      {
        "ff000000 ff000000 00000000 40400000 40000000 00000000 40000000 3f800000 00000000 ",
        "3e800000 bf000000 3f400000 3f800000 0 3f800000 ",
        "0 0 3f800000 0 0 3f800000 0 0 0"
      },
      1
  );
  built = two_level_case(0, 0, 0, 0);
  if (built.pos != given.pos || built.dir != given.dir || built.record != given.record ||
      built.w != given.w || built.gamma != given.gamma || built.t != given.t)
    tb_error("cross_two_level: the built first case differs from its words");

  // 36 world hits, then 18 UV hits
  for (int kind = 0; kind < 3; kind++)
    for (int pair = 0; pair < int'(CrossPairs); pair++)
      for (int flipped = 0; flipped < 2; flipped++) begin
        bit uv_pattern = kind == 2, plane_x = kind == 1;
        word_case_t  hit_case = two_level_case(pair, uv_pattern, plane_x, flipped == 1);
        krl_hit_item item = word_hit(hit_case);
        check_two_level_model(hit_case.name, item, pair, uv_pattern, plane_x);
        names.push_back(hit_case.name);
        items.push_back(item);
      end
  run_named("cross_two_level", names, items);
endtask

// A major axis whose image carries B1 + B2 at 2^-52.5 of B1, in variants that keep that
// structure: the triangle mirrored, its axes turned, every sign flipped, d reversed, the UVs
// mirrored, u and v swapped, and vertices 1 and 2 swapped with their UVs. A reflection or a
// turn leaves every dot product and so B1 and B2 unchanged, and reversing d negates both.
krl_ref_model weight_model;

function automatic word_case_t weight_variant(word_case_t given, string name);
  word_case_t hit_case = given;
  hit_case.name = name;
  case (name)
    "mirror_x", "mirror_y", "mirror_z": begin
      int axis = name == "mirror_x" ? 0 : name == "mirror_y" ? 1 : 2;
      for (int k = 0; k < 3; k++) hit_case.pos[3*k+axis][31] = ~hit_case.pos[3*k+axis][31];
      hit_case.dir[axis][31] = ~hit_case.dir[axis][31];
    end
    "turn_axes":
    for (int k = 0; k < 3; k++) begin
      for (int axis = 0; axis < 3; axis++) hit_case.pos[3*k+axis] = given.pos[3*k+(axis+1)%3];
      hit_case.dir[k] = given.dir[(k+1)%3];
    end
    "negate_all": begin
      foreach (hit_case.pos[i]) hit_case.pos[i][31] = ~hit_case.pos[i][31];
      foreach (hit_case.dir[i]) hit_case.dir[i][31] = ~hit_case.dir[i][31];
    end
    "reverse_d": foreach (hit_case.dir[i]) hit_case.dir[i][31] = ~hit_case.dir[i][31];
    "mirror_u": for (int k = 0; k < 3; k++) hit_case.record[2*k][31] = ~hit_case.record[2*k][31];
    "mirror_v":
    for (int k = 0; k < 3; k++) hit_case.record[2*k+1][31] = ~hit_case.record[2*k+1][31];
    "swap_uv":
    for (int k = 0; k < 3; k++) begin
      hit_case.record[2*k]   = given.record[2*k+1];
      hit_case.record[2*k+1] = given.record[2*k];
    end
    "swap_vertices":
    for (int axis = 0; axis < 3; axis++) begin
      hit_case.pos[3+axis] = given.pos[6+axis];
      hit_case.pos[6+axis] = given.pos[3+axis];
      if (axis < 2) begin
        hit_case.record[2+axis] = given.record[4+axis];
        hit_case.record[4+axis] = given.record[2+axis];
      end
    end
    "swap_uv_mirror_x_reverse_d":
    for (int k = 0; k < 3; k++) begin
      hit_case.record[2*k]   = given.record[2*k+1];
      hit_case.record[2*k+1] = given.record[2*k];
      hit_case.pos[3*k][31]  = ~given.pos[3*k][31];
      hit_case.dir[k][31]    = k == 0 ? given.dir[k][31] : ~given.dir[k][31];
    end
    "given": ;
    default: $fatal(1, "axis_weight_cancel: unknown variant %s", name);
  endcase
  return hit_case;
endfunction

task automatic test_axis_weight_cancel();
  string variants[$] = '{
      "given",
      "mirror_x",
      "mirror_y",
      "mirror_z",
      "turn_axes",
      "negate_all",
      "reverse_d",
      "mirror_u",
      "mirror_v",
      "swap_uv",
      "swap_vertices",
      "swap_uv_mirror_x_reverse_d"
  };
  word_case_t given;
  string names[$];
  krl_hit_item items[$];
  int unsigned held = 0;
  knobs.hits = 0;
  start();
  weight_model = new();
  weight_model.set_cfg(krl_cfg_features(1, 1, 1));

  given = words_case(
      "given",
      {
        "144a1610 449276fe df686f95 c5259776 3e7a790f 449a5c1f bb3c55be 44c1e6bd c4e20eb6 ",
        "b5a5d8a6 8044c026 341eebc4 3c0464f8 0 3d40518f ",
        "5677396d 63f8bb79 806162c9 17d919ee c361fb38 2dae81e4 0 0 0"
      },
      1
  );

  foreach (variants[i]) begin
    word_case_t hit_case = weight_variant(given, variants[i]);
    krl_hit_req_t req;
    record_words_t record;
    desc_words_t desc;
    krl_ref_model::detail_t detail;
    word_request(hit_case, req, record, desc);
    void'(weight_model.predict(req, record, desc, 0, 0, regs_shadow));
    detail = weight_model.last_detail;
    $display("axis_weight_cancel: %s, model axis (%.9f, %.9f), float64 (%.9f, %.9f)%s",
             variants[i], detail.axis_u, detail.axis_v, detail.axis_float64_u,
             detail.axis_float64_v, detail.axis_components ? ", held by component" : "");
    if (detail.axis_components) held++;

    // The exact axis of the given hit is (0.000158, 1.0)
    if (variants[i] == "given" && (!detail.axis_components || magnitude(
            detail.axis_u - 0.000158
        ) > 0.000001 || magnitude(
            detail.axis_v - 1.0
        ) > 2.0 ** -20))
      tb_error($sformatf(
               "axis_weight_cancel: the model gives the axis (%.9f, %.9f)%s, expected (0.000158, 1.0)",
               detail.axis_u,
               detail.axis_v,
               detail.axis_components ? "" : " and does not hold it by component"
               ));
    names.push_back(variants[i]);
    items.push_back(word_hit(hit_case));
  end
  $display("axis_weight_cancel: %0d of %0d hits held to the exact axis by component", held,
           variants.size());
  if (held != variants.size())
    tb_error($sformatf(
             "axis_weight_cancel: only %0d of %0d variants held by component", held, variants.size()
             ));
  if (!Cfg.en_aniso)
    $display("axis_weight_cancel: no anisotropic footprint in this build, axis must be zero");
  run_named("axis_weight_cancel", names, items);
endtask

// Major axes along an edge. d projected runs along the edge opposite one vertex, so that the
// weight of that vertex is 2^-36 to 2^-44 of its terms, and the UVs of that vertex lie far from
// the other two, whose small step at right angles gives a second term of the same size.
localparam int EdgeCancelLow = 36;
localparam int EdgeCancelHigh = 44;
localparam int unsigned EdgeSearchSteps = 1 << 22;
localparam int unsigned EdgeSecondEvery = 1 << 14;

krl_ref_model edge_model;

function automatic real edge_dot(real a[3], real b[3]);
  return a[0] * b[0] + a[1] * b[1] + a[2] * b[2];
endfunction

function automatic real edge_ulp(real value);
  logic [63:0] bits = $realtobits(value);
  int exponent = int'(bits[62:52]) - 1023;
  return 2.0 ** (exponent - 23);
endfunction

function automatic bit fp32_vector(real value[3]);
  foreach (value[k]) if (from_fp32(to_fp32(value[k])) != value[k]) return 0;
  return 1;
endfunction

// An FP32 d near wanted whose weight d·g lies between 2^-(exponent+1) and 2^-exponent of the
// weight's terms. The component along which g is largest is solved for, and the other two are
// stepped an ulp at a time until the rounding of the solved one leaves a weight in that band.
function automatic bit edge_direction(real wanted[3], real g[3], real e1[3], real e2[3],
                                      int exponent, output real d[3], output real ratio);
  int solved = 0, first, second;
  real first_start, first_ulp, second_ulp, solved_ulp, weight, terms;
  real low = 2.0 ** (-exponent - 1), high = 2.0 ** (-exponent);
  real e11 = edge_dot(e1, e1), e22 = edge_dot(e2, e2), e12 = edge_dot(e1, e2);
  for (int axis = 1; axis < 3; axis++) if (magnitude(g[axis]) > magnitude(g[solved])) solved = axis;
  first = (solved + 1) % 3;
  second = (solved + 2) % 3;
  first_start = from_fp32(to_fp32(wanted[first]));
  d[second] = from_fp32(to_fp32(wanted[second]));
  first_ulp = edge_ulp(first_start);
  second_ulp = edge_ulp(d[second]);
  solved_ulp = edge_ulp(from_fp32(to_fp32(wanted[solved])));
  ratio = 1.0;

  for (int unsigned step = 0; step < EdgeSearchSteps; step++) begin
    int unsigned turn = step % EdgeSecondEvery;
    real offset = real'((turn + 1) / 2);
    if (turn == 0 && step != 0) d[second] += second_ulp;
    d[first] = first_start + (turn % 2 == 0 ? offset : -offset) * first_ulp;
    d[solved] = -(d[first] * g[first] + d[second] * g[second]) / g[solved];
    d[solved] = $floor(d[solved] / solved_ulp + 0.5) * solved_ulp;
    weight = edge_dot(d, g);
    terms = magnitude(edge_dot(d, e1)) * e22 + magnitude(edge_dot(d, e2) * e12);
    ratio = magnitude(weight) / terms;
    if (ratio > low && ratio <= high && fp32_vector(d)) return 1;
  end
  return 0;
endfunction

function automatic word_case_t edge_case(string name, int exponent, int vertex, output real ratio);
  real p[3][3], e1[3], e2[3], c[3], g[3], wanted[3], d[3];
  real e11, e12, e22, c_norm, e2_norm, angle, size, sign;
  real far_weight, near_weight, spread, step, base[2], uv[3][2], positions[9], uv_flat[6];
  word_t normals[3] = '{default: '0};

  // Well-shaped triangle of size about 1, with vertex 1 the cancelling one
  forever begin
    krl_scene::vec_t leg[2];
    for (int axis = 0; axis < 3; axis++) p[0][axis] = from_fp32(to_fp32(uniform(-1.0, 1.0)));
    foreach (leg[k]) leg[k] = scene.scale(scene.random_unit(), uniform(0.5, 1.5));
    p[1] = '{
        from_fp32(to_fp32(p[0][0] + leg[0].x)),
        from_fp32(to_fp32(p[0][1] + leg[0].y)),
        from_fp32(to_fp32(p[0][2] + leg[0].z))
    };
    p[2] = '{
        from_fp32(to_fp32(p[0][0] + leg[1].x)),
        from_fp32(to_fp32(p[0][1] + leg[1].y)),
        from_fp32(to_fp32(p[0][2] + leg[1].z))
    };
    for (int axis = 0; axis < 3; axis++) begin
      e1[axis] = p[1][axis] - p[0][axis];
      e2[axis] = p[2][axis] - p[0][axis];
    end
    c = '{
        e1[1] * e2[2] - e1[2] * e2[1],
        e1[2] * e2[0] - e1[0] * e2[2],
        e1[0] * e2[1] - e1[1] * e2[0]
    };
    e11 = edge_dot(e1, e1);
    e22 = edge_dot(e2, e2);
    e12 = edge_dot(e1, e2);
    c_norm = $sqrt(edge_dot(c, c));
    if (c_norm < 0.4 * $sqrt(e11 * e22)) continue;

    // d along p2 - p0 and the normal, then moved to FP32 values that keep the weight in the band
    for (int axis = 0; axis < 3; axis++) g[axis] = e1[axis] * e22 - e2[axis] * e12;
    e2_norm = $sqrt(e22);
    angle = uniform(0.2, 1.3);
    size = log_uniform(-1.0, 1.0);
    sign = coin() ? 1.0 : -1.0;
    for (int axis = 0; axis < 3; axis++)
    wanted[axis] = size *
        (sign * $cos(angle) * e2[axis] / e2_norm + $sin(angle) * c[axis] / c_norm);
    if (edge_direction(wanted, g, e1, e2, exponent, d, ratio)) break;
  end

  // Vertex 1 far out in UV, vertex 2 a small step from vertex 0 at right angles to it
  far_weight = edge_dot(d, g);
  near_weight = edge_dot(d, e2) * e11 - edge_dot(d, e1) * e12;
  spread = log_uniform(10.5, 13.0);
  angle = uniform(0.0, 6.283185307179586);
  foreach (base[k]) base[k] = (coin() ? 1.0 : -1.0) * log_uniform(-23.0, -20.0);
  step = (coin() ? 1.0 : -1.0) * magnitude(far_weight) * spread / magnitude(near_weight) *
      log_uniform(-1.5, 1.5);
  uv[0] = base;
  uv[1] = '{base[0] + spread * $cos(angle), base[1] + spread * $sin(angle)};
  uv[2] = '{base[0] - step * $sin(angle), base[1] + step * $cos(angle)};

  // Vertices turned so that the cancelling one lands at the wanted index
  for (int k = 0; k < 3; k++) begin
    int from = (k - vertex + 4) % 3;
    for (int axis = 0; axis < 3; axis++) positions[3*k+axis] = p[from][axis];
    uv_flat[2*k]   = uv[from][0];
    uv_flat[2*k+1] = uv[from][1];
  end
  return real_case(name, positions, d, 1.0, 0.0, 1.0, uv_flat, normals);
endfunction

task automatic test_axis_edge();
  int unsigned bands = EdgeCancelHigh - EdgeCancelLow + 1, per_band, total_held = 0;
  int unsigned band_hits[EdgeCancelHigh+1], band_held[EdgeCancelHigh+1];
  int unsigned band_failed[EdgeCancelHigh+1];
  int hit_band[$];
  word_case_t given;
  string names[$];
  krl_hit_item items[$];
  krl_ref_model::detail_t detail;
  knobs.hits = 288;
  start();
  per_band   = (knobs.hits + bands - 1) / bands;
  edge_model = new();
  edge_model.set_cfg(krl_cfg_features(1, 1, 1));
  for (int exponent = 0; exponent <= EdgeCancelHigh; exponent++) begin
    band_hits[exponent]   = 0;
    band_held[exponent]   = 0;
    band_failed[exponent] = 0;
  end

  // d projected runs along p2 - p0 to about 2^-43, and u1, v1 = 1,921, 7,963
  given = words_case(
      "given",
      {
        "3f1477c5 be85b28b bf023d09 bf63c12f 3ee579f3 bec7cf8f 3e816a28 bf0ccc79 3f113737 ",
        "3e7d76cf 3f468024 3fae8fa1 3f800000 0 3f800000 ",
        "34c75f81 34fa661d 44f0308d 45f8dba6 34c77438 34fa611d 0 0 0"
      },
      1
  );
  begin
    krl_hit_req_t  req;
    record_words_t record;
    desc_words_t   desc;
    word_request(given, req, record, desc);
    void'(edge_model.predict(req, record, desc, 0, 0, regs_shadow));
    detail = edge_model.last_detail;
  end
  $display("axis_edge: given, model axis (%.6f, %.6f), float64 (%.6f, %.6f)%s", detail.axis_u,
           detail.axis_v, detail.axis_float64_u, detail.axis_float64_v,
           detail.axis_components ? ", held by component" : "");
  if (!detail.axis_components || magnitude(
          detail.axis_u - 0.651044
      ) > 0.000001 || magnitude(
          detail.axis_v + 0.759040
      ) > 0.000001)
    tb_error($sformatf(
             "axis_edge: the model gives the axis (%.6f, %.6f)%s, expected (0.651044, -0.759040)",
             detail.axis_u,
             detail.axis_v,
             detail.axis_components ? "" : " and does not hold it by component"
             ));
  names.push_back("given");
  items.push_back(word_hit(given));
  hit_band.push_back(-1);

  // Drawn hits, the same number in each band of cancellation
  for (int exponent = EdgeCancelLow; exponent <= EdgeCancelHigh; exponent++)
    for (int unsigned n = 0; n < per_band; n++) begin
      string name = $sformatf("edge_%0d_%0d", exponent, n);
      real ratio;
      word_case_t hit_case = edge_case(name, exponent, int'(n % 3), ratio);
      krl_hit_req_t req;
      record_words_t record;
      desc_words_t desc;
      word_request(hit_case, req, record, desc);
      void'(edge_model.predict(req, record, desc, 0, 0, regs_shadow));
      band_hits[exponent]++;
      if (edge_model.last_detail.axis_components) begin
        band_held[exponent]++;
        total_held++;
      end
      $display("axis_edge: %s, weight 2^%.2f of its terms, exact axis (%.6f, %.6f)%s", name, $ln
               (ratio) / $ln(2.0), edge_model.last_detail.axis_u, edge_model.last_detail.axis_v,
               edge_model.last_detail.axis_components ? ", held by component" : "");
      names.push_back(name);
      items.push_back(word_hit(hit_case));
      hit_band.push_back(exponent);
    end

  if (!Cfg.en_aniso)
    $display("axis_edge: no anisotropic footprint in this build, axis must be zero");
  run_named("axis_edge", names, items);

  foreach (items[i]) if (hit_band[i] >= 0 && items[i].mismatch != "") band_failed[hit_band[i]]++;
  for (int exponent = EdgeCancelLow; exponent <= EdgeCancelHigh; exponent++)
    $display(
        "FIGURES axis_edge: weight 2^-%0d to 2^-%0d of its terms, %0d hits, %s %0d, %s %0d",
        exponent + 1,
        exponent,
        band_hits[exponent],
        "held by component",
        band_held[exponent],
        "differ from the model",
        band_failed[exponent]
    );
  if (2 * total_held < names.size() - 1)
    tb_error($sformatf(
             "axis_edge: only %0d of %0d drawn hits held by component", total_held, names.size() - 1
             ));
endtask
