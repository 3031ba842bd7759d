// Traversal model: rays over synthetic scenes
class krl_scene;
  typedef struct {
    real x;
    real y;
    real z;
  } vec_t;

  localparam logic [AddrW-1:0] RecordRegion = 48'h0100_0000_0000;
  localparam logic [AddrW-1:0] FixedRecordRegion = 48'h0200_0000_0000;
  localparam int unsigned PlaneCells = 32;
  localparam int unsigned PlaneTextures = 4;
  localparam int unsigned MirrorRings = 16;
  localparam int unsigned MirrorSectors = 32;
  localparam real MirrorRadius = 4.0;
  localparam logic [TexIdW-1:0] PoisonTexBase = 16'he000;
  localparam int unsigned NumPoisonTex = 16;
  localparam logic [TexIdW-1:0] ColdTexBase = 16'h1000;
  localparam int unsigned NumColdTex = 'hc000;
  localparam logic [TexIdW-1:0] CaseTexBase = 16'hf000;

  krl_memory memory;
  krl_knobs knobs;
  logic [AddrW-1:0] desc_base = '0;

  longint unsigned records_made = 0;
  int unsigned lane_next[32];
  int unsigned burst_warp = 0;
  int unsigned burst_lane = 0;
  logic [TexIdW-1:0] hot_textures[$];
  int unsigned case_tex_next = 0;
  int unsigned groups_made = 0;
  bit fixed_record_written[longint unsigned];

  function new(krl_memory memory, krl_knobs knobs);
    this.memory = memory;
    this.knobs  = knobs;
    for (int i = 0; i < 32; i++) lane_next[i] = 0;
  endfunction

  // Vector helpers
  function automatic vec_t vec(real x, real y, real z);
    vec_t v;
    v.x = x;
    v.y = y;
    v.z = z;
    return v;
  endfunction

  function automatic vec_t add(vec_t a, vec_t b);
    return vec(a.x + b.x, a.y + b.y, a.z + b.z);
  endfunction

  function automatic vec_t sub(vec_t a, vec_t b);
    return vec(a.x - b.x, a.y - b.y, a.z - b.z);
  endfunction

  function automatic vec_t scale(vec_t a, real s);
    return vec(a.x * s, a.y * s, a.z * s);
  endfunction

  function automatic real dot(vec_t a, vec_t b);
    return a.x * b.x + a.y * b.y + a.z * b.z;
  endfunction

  function automatic vec_t cross_product(vec_t a, vec_t b);
    return vec(a.y * b.z - a.z * b.y, a.z * b.x - a.x * b.z, a.x * b.y - a.y * b.x);
  endfunction

  function automatic vec_t unit(vec_t a);
    return scale(a, 1.0 / $sqrt(dot(a, a)));
  endfunction

  function automatic vec_t random_unit();
    vec_t v;
    do
    v = vec(uniform(-1, 1), uniform(-1, 1), uniform(-1, 1));
    while (dot(
        v, v
    ) > 1.0 || dot(
        v, v
    ) < 1.0e-3);
    return unit(v);
  endfunction

  function automatic fp32_t random_sign(real magnitude);
    return to_fp32(coin() ? -magnitude : magnitude);
  endfunction

  // Octahedral normal, x in bits 15:0 and y in bits 31:16
  function automatic word_t oct_encode(vec_t n);
    return krl_cases::oct_encode(n.x, n.y, n.z);
  endfunction

  // Descriptors
  function automatic desc_words_t desc_for(logic [TexIdW-1:0] tex_id);
    desc_words_t words;
    int unsigned hash = (32'(tex_id) ^ desc_base[36:5]) * 32'h9e37_79b1;
    int unsigned width_log = 32'(hash[7:4]) % 13;
    int unsigned height_log = 32'(hash[11:8]) % 13;
    int unsigned width = (1 << width_log) + (hash[12] ? 32'(hash[23:16]) % (1 << width_log) : 0);
    int unsigned height = (1 << height_log) + (hash[13] ? 32'(hash[31:24]) % (1 << height_log) : 0);
    words[0] = {16'(height - 1), 16'(width - 1)};
    for (int i = 1; i < DescWords; i++) words[i] = hash ^ (32'h0101_0101 * i);
    return words;
  endfunction

  function automatic logic [AddrW-1:0] desc_address(logic [TexIdW-1:0] tex_id);
    return desc_base + AddrW'(tex_id) * DescSize;
  endfunction

  function automatic bit poisoned(logic [TexIdW-1:0] tex_id);
    return tex_id >= PoisonTexBase && 32'(tex_id) < 32'(PoisonTexBase) + NumPoisonTex;
  endfunction

  function automatic void ensure_desc(logic [TexIdW-1:0] tex_id);
    logic [AddrW-1:0] address = desc_address(tex_id);
    if (memory.written(address)) return;
    memory.write_desc(address, desc_for(tex_id));
    if (poisoned(tex_id)) memory.set_response(address, tex_id[0] ? AxiRespDecerr : AxiRespSlverr);
  endfunction

  function automatic real desc_area(logic [TexIdW-1:0] tex_id);
    desc_words_t words = desc_for(tex_id);
    return real'(words[0][15:0] + 1) * real'(words[0][31:16] + 1);
  endfunction

  function automatic logic [TexIdW-1:0] pick_texture();
    logic [TexIdW-1:0] tex_id;
    if (hot_textures.size() == 0)
      for (int i = 0; i < knobs.num_hot_textures; i++) hot_textures.push_back(TexIdW'(i * 7 + 3));
    if (knobs.desc_err > 0 && chance(knobs.desc_err))
      tex_id = PoisonTexBase + TexIdW'($urandom_range(NumPoisonTex - 1));
    else if (knobs.many_textures) tex_id = TexIdW'($urandom_range(1023));
    else if (chance(knobs.desc_hit_target))
      tex_id = hot_textures[$urandom_range(hot_textures.size()-1)];
    else tex_id = ColdTexBase + TexIdW'($urandom_range(NumColdTex - 1));
    ensure_desc(tex_id);
    return tex_id;
  endfunction

  // Records
  function automatic logic [AddrW-1:0] new_record_address();
    records_made++;
    return RecordRegion + AddrW'(records_made) * RecordSize;
  endfunction

  function automatic void inject_fetch_error(logic [AddrW-1:0] address);
    logic [AxiRespW-1:0] response = coin() ? AxiRespSlverr : AxiRespDecerr;
    case ($urandom_range(
        2
    ))
      0: memory.set_response(address, response);
      1: memory.set_response(address + AddrW'(BeatBytes), response);
      default: begin
        memory.set_response(address, response);
        memory.set_response(address + AddrW'(BeatBytes), response);
      end
    endcase
  endfunction

  function automatic void write_record(logic [AddrW-1:0] address, real u[3], real v[3],
                                       word_t normals[3], bit allow_errors);
    record_words_t words;
    for (int k = 0; k < 3; k++) begin
      words[2*k]   = to_fp32(u[k]);
      words[2*k+1] = to_fp32(v[k]);
      words[6+k]   = normals[k];
    end
    for (int i = 9; i < RecordWords; i++) words[i] = $urandom;
    memory.write_record(address, words);
    if (allow_errors && knobs.fetch_err > 0 && chance(knobs.fetch_err)) inject_fetch_error(address);
    else if (chance(0.01))
      memory.set_response(address + AddrW'(BeatBytes * $urandom_range(1)), RespExokay);
  endfunction

  // Warp and lane
  function automatic void assign_lane(krl_hit_item item);
    if (knobs.warp_burst) begin
      item.req.warp = WarpW'(burst_warp);
      item.req.lane = LaneW'(burst_lane);
      burst_lane++;
      if (burst_lane == 32) begin
        burst_lane = 0;
        burst_warp = knobs.burst_in_turn ? (burst_warp + 1) % 32 : $urandom_range(31);
      end
    end else begin
      int unsigned warp = $urandom_range(knobs.num_active_warps - 1);
      item.req.warp = WarpW'(warp);
      item.req.lane = LaneW'(lane_next[warp]);
      lane_next[warp]++;
    end
  endfunction

  function automatic void set_positions(krl_hit_item item, vec_t p[3]);
    for (int k = 0; k < 3; k++) begin
      item.req.pos[k][0] = to_fp32(p[k].x);
      item.req.pos[k][1] = to_fp32(p[k].y);
      item.req.pos[k][2] = to_fp32(p[k].z);
    end
  endfunction

  function automatic void set_direction(krl_hit_item item, vec_t d);
    item.req.dir[0] = to_fp32(d.x);
    item.req.dir[1] = to_fp32(d.y);
    item.req.dir[2] = to_fp32(d.z);
  endfunction

  function automatic real wide_aspect();
    return chance(0.3) ? log_uniform(0, 24) : log_uniform(0, 3);
  endfunction

  // Random triangles
  function automatic krl_hit_item random_triangle();
    krl_hit_item item = new();
    vec_t axis_a, axis_b, normal, e1, e2, p[3], tangent, d;
    real area, aspect, length, height, skew, offset, cosine, sine, d_scale;
    real w, w_hit, gt, t, log_target, log_uv_area, uv_area, uv_length, uv_height, uv_angle;
    real u[3], v[3];
    word_t normals[3];

    // World triangle
    axis_a = random_unit();
    axis_b = unit(sub(random_unit(), scale(axis_a, dot(random_unit(), axis_a))));
    axis_b = unit(sub(axis_b, scale(axis_a, dot(axis_b, axis_a))));
    normal = cross_product(axis_a, axis_b);
    area = log_uniform(-30, 20);
    aspect = wide_aspect();
    length = $sqrt(area * aspect);
    height = area / length;
    skew = uniform(-0.5, 1.5);
    e1 = scale(axis_a, length);
    e2 = add(scale(axis_a, skew * length), scale(axis_b, height));
    offset = length * log_uniform(-3, 3);
    p[0] = scale(random_unit(), offset * uniform(0, 1));
    p[1] = add(p[0], e1);
    p[2] = add(p[0], e2);
    set_positions(item, p);

    // Direction with |n.d| of at least 2^-10
    cosine = chance(0.5) ? log_uniform(-9.9, 0) : uniform(0.1, 1.0);
    sine = $sqrt(1.0 - cosine * cosine);
    tangent = unit(add(scale(axis_a, uniform(-1, 1)), scale(axis_b, uniform(-1, 1))));
    d = add(scale(normal, coin() ? cosine : -cosine), scale(tangent, sine));
    d_scale = log_uniform(-3, 3);
    set_direction(item, scale(d, d_scale));

    // Cone, sometimes past its focus
    w = log_uniform(-20, 10);
    if (chance(0.1)) w = -w;
    gt = magnitude(w) * log_uniform(-10, 2) * (coin() ? 1.0 : -1.0);
    t = log_uniform(-4, 8);
    item.req.w = to_fp32(w);
    item.req.t = to_fp32(t);
    item.req.gamma = to_fp32(gt / t);
    w_hit = w + gt;
    item.req.secondary = chance(0.3);
    item.req.tex_id = pick_texture();

    // Texture triangle, mostly sized so that the LOD lands inside the clamps
    log_target = uniform(-24, 28);
    if (chance(0.8) && magnitude(w_hit) > 0)
      log_uv_area = 2.0 * (log_target - $ln(
          magnitude(w_hit)
      ) / $ln(
          2.0
      ) + $ln(
          cosine
      ) / $ln(
          2.0
      )) + $ln(
          area
      ) / $ln(
          2.0
      ) - $ln(
          desc_area(item.req.tex_id)
      ) / $ln(
          2.0
      );
    else log_uv_area = uniform(-30, 20);
    if (log_uv_area < -30) log_uv_area = -30;
    if (log_uv_area > 20) log_uv_area = 20;
    uv_area = 2.0 ** log_uv_area;
    aspect = wide_aspect();
    uv_length = $sqrt(uv_area * aspect);
    uv_height = uv_area / uv_length * (coin() ? 1.0 : -1.0);
    uv_angle = uniform(0, 6.283185307);
    skew = uniform(-0.5, 1.5);
    u[0] = uniform(-1, 1) * uv_length * log_uniform(-3, 3);
    v[0] = uniform(-1, 1) * uv_length * log_uniform(-3, 3);
    u[1] = u[0] + uv_length * $cos(uv_angle);
    v[1] = v[0] + uv_length * $sin(uv_angle);
    u[2] = u[0] + skew * uv_length * $cos(uv_angle) - uv_height * $sin(uv_angle);
    v[2] = v[0] + skew * uv_length * $sin(uv_angle) + uv_height * $cos(uv_angle);

    for (int k = 0; k < 3; k++)
    normals[k] = oct_encode(unit(add(normal, scale(random_unit(), 0.2))));
    item.req.rec_addr = new_record_address();
    write_record(item.req.rec_addr, u, v, normals, 1);
    assign_lane(item);
    return item;
  endfunction

  // Textured plane: a grid at z = 0 seen from one camera
  function automatic krl_hit_item plane_hit();
    krl_hit_item item = new();
    vec_t camera = vec(16.0, -10.0, 8.0);
    vec_t p[3], hit, d;
    int unsigned cell_x = $urandom_range(PlaneCells - 1);
    int unsigned cell_y = $urandom_range(PlaneCells - 1);
    int unsigned half = $urandom_range(1);
    int unsigned facet = cell_y * PlaneCells + cell_x;
    longint unsigned triangle = 64'(facet * 2 + half);
    real a, b, t, gamma, u[3], v[3], uv_scale;
    word_t normals[3];

    if (half == 0) begin
      p[0] = vec(cell_x, cell_y, 0);
      p[1] = vec(cell_x + 1, cell_y, 0);
      p[2] = vec(cell_x, cell_y + 1, 0);
    end else begin
      p[0] = vec(cell_x + 1, cell_y + 1, 0);
      p[1] = vec(cell_x, cell_y + 1, 0);
      p[2] = vec(cell_x + 1, cell_y, 0);
    end
    set_positions(item, p);
    do begin
      a = uniform(0, 1);
      b = uniform(0, 1);
    end while (a + b > 1.0);
    hit = add(p[0], add(scale(sub(p[1], p[0]), a), scale(sub(p[2], p[0]), b)));
    d   = sub(hit, camera);
    t   = $sqrt(dot(d, d));
    set_direction(item, scale(d, 1.0 / t));
    gamma = log_uniform(-12, -8);
    item.req.w = to_fp32(2.0 ** -20);
    item.req.gamma = to_fp32(gamma);
    item.req.t = to_fp32(t);
    item.req.secondary = chance(0.2);
    item.req.tex_id = TexIdW'(triangle % 64'(PlaneTextures) + 1);
    ensure_desc(item.req.tex_id);

    item.req.rec_addr = FixedRecordRegion + AddrW'(triangle) * RecordSize;
    if (!fixed_record_written.exists(64'(item.req.rec_addr))) begin
      uv_scale = 1.0 / (2.0 ** real'(triangle % 5));
      for (int k = 0; k < 3; k++) begin
        u[k] = p[k].x * uv_scale;
        v[k] = p[k].y * uv_scale;
        normals[k] = oct_encode(vec(0, 0, 1));
      end
      write_record(item.req.rec_addr, u, v, normals, 0);
      fixed_record_written[64'(item.req.rec_addr)] = 1;
    end
    assign_lane(item);
    return item;
  endfunction

  // Concave mirror: a sphere mesh with outward normals, hit from both sides
  function automatic vec_t sphere_point(int unsigned ring, int unsigned sector);
    real theta = 3.141592653589793 * (real'(ring) + 0.5) / real'(MirrorRings + 1);
    real phi = 6.283185307179586 * real'(sector) / real'(MirrorSectors);
    return vec(
        MirrorRadius * $sin(
            theta
        ) * $cos(
            phi
        ),
        MirrorRadius * $sin(
            theta
        ) * $sin(
            phi
        ),
        MirrorRadius * $cos(
            theta)
    );
  endfunction

  function automatic void mirror_triangle(int unsigned triangle, output vec_t p[3]);
    int unsigned facet = triangle / 2;
    int unsigned ring = facet / MirrorSectors;
    int unsigned sector = facet % MirrorSectors;
    if (triangle % 2 == 0) begin
      p[0] = sphere_point(ring, sector);
      p[1] = sphere_point(ring + 1, sector);
      p[2] = sphere_point(ring, (sector + 1) % MirrorSectors);
    end else begin
      p[0] = sphere_point(ring + 1, (sector + 1) % MirrorSectors);
      p[1] = sphere_point(ring, (sector + 1) % MirrorSectors);
      p[2] = sphere_point(ring + 1, sector);
    end
  endfunction

  // Normals point out of the sphere.
  function automatic logic [AddrW-1:0] mirror_record(int unsigned triangle, vec_t p[3]);
    logic [AddrW-1:0] address = FixedRecordRegion + 48'h10_0000 + AddrW'(triangle) * RecordSize;
    real u[3], v[3];
    word_t normals[3];
    if (!fixed_record_written.exists(64'(address))) begin
      for (int k = 0; k < 3; k++) begin
        u[k] = $atan2(p[k].y, p[k].x) / 6.283185307179586;
        v[k] = p[k].z / MirrorRadius;
        normals[k] = oct_encode(unit(p[k]));
      end
      write_record(address, u, v, normals, 0);
      fixed_record_written[64'(address)] = 1;
    end
    return address;
  endfunction

  function automatic krl_hit_item mirror_hit();
    krl_hit_item item = new();
    int unsigned ring = $urandom_range(MirrorRings - 1);
    int unsigned sector = $urandom_range(MirrorSectors - 1);
    int unsigned half = $urandom_range(1);
    int unsigned triangle = (ring * MirrorSectors + sector) * 2 + half;
    vec_t p[3], hit, origin, d;
    real a, b, t, w, gamma;

    mirror_triangle(triangle, p);
    set_positions(item, p);
    do begin
      a = uniform(0, 1);
      b = uniform(0, 1);
    end while (a + b > 1.0);
    hit = add(p[0], add(scale(sub(p[1], p[0]), a), scale(sub(p[2], p[0]), b)));
    if (chance(0.6)) origin = scale(random_unit(), MirrorRadius * uniform(0, 0.5));
    else origin = scale(unit(hit), MirrorRadius * uniform(2, 4));
    d = sub(hit, origin);
    t = $sqrt(dot(d, d));
    set_direction(item, scale(d, 1.0 / t));

    // Reflected cones converge, and some pass their focus before this hit.
    w = log_uniform(-10, -2);
    if (chance(0.5)) gamma = -w / (t * uniform(0.5, 2.0));
    else gamma = log_uniform(-12, -6) * (coin() ? 1.0 : -1.0);
    item.req.w = to_fp32(w);
    item.req.gamma = to_fp32(gamma);
    item.req.t = to_fp32(t);
    item.req.secondary = 1;
    item.req.tex_id = pick_texture();
    item.req.rec_addr = mirror_record(triangle, p);
    assign_lane(item);
    return item;
  endfunction

  // Nearest mesh triangle along a ray, as the block's FP32 vertices place it
  function automatic bit mirror_trace(vec_t origin, vec_t d, output int unsigned nearest,
                                      output real nearest_t, output vec_t face_normal);
    vec_t p[3], e1, e2, h, s, q;
    real det, u, v, t;
    nearest_t = 1.0e30;
    nearest = 0;
    face_normal = vec(0, 0, 0);
    for (int unsigned triangle = 0; triangle < 2 * MirrorRings * MirrorSectors; triangle++) begin
      mirror_triangle(triangle, p);
      for (int k = 0; k < 3; k++)
      p[k] =
          vec(from_fp32(to_fp32(p[k].x)), from_fp32(to_fp32(p[k].y)), from_fp32(to_fp32(p[k].z)));
      e1  = sub(p[1], p[0]);
      e2  = sub(p[2], p[0]);
      h   = cross_product(d, e2);
      det = dot(e1, h);
      if (magnitude(det) < 1.0e-12) continue;
      s = sub(origin, p[0]);
      u = dot(s, h) / det;
      if (u < 0.0 || u > 1.0) continue;
      q = cross_product(s, e1);
      v = dot(d, q) / det;
      if (v < 0.0 || u + v > 1.0) continue;
      t = dot(e2, q) / det;
      if (t > 1.0e-4 && t < nearest_t) begin
        nearest_t = t;
        nearest = triangle;
        face_normal = unit(cross_product(e1, e2));
      end
    end
    return nearest_t < 1.0e30;
  endfunction

  // Hit of a ray from origin along unit d on the mesh, with the cone at the origin
  function automatic krl_hit_item mirror_hit_along(vec_t origin, vec_t d, fp32_t w, fp32_t gamma,
                                                   output vec_t hit, output vec_t face_normal);
    krl_hit_item item;
    vec_t p[3];
    int unsigned triangle;
    real t;
    if (!mirror_trace(origin, d, triangle, t, face_normal)) return null;
    item = new();
    mirror_triangle(triangle, p);
    set_positions(item, p);
    set_direction(item, d);
    hit = add(origin, scale(d, t));
    item.req.w = w;
    item.req.gamma = gamma;
    item.req.t = to_fp32(t);
    item.req.secondary = 1;
    item.req.tex_id = pick_texture();
    item.req.rec_addr = mirror_record(triangle, p);
    assign_lane(item);
    return item;
  endfunction

  // Flat mirror far from the origin, every vertex normal the same encoding
  function automatic krl_hit_item flat_mirror_hit();
    krl_hit_item item = new();
    vec_t center, axis_a, axis_b, normal, tangent, p[3], d;
    real size, cosine, sine, u[3], v[3];
    word_t normals[3];

    center = scale(random_unit(), log_uniform(6, 12));
    axis_a = random_unit();
    axis_b = random_unit();
    axis_b = unit(sub(axis_b, scale(axis_a, dot(axis_b, axis_a))));
    normal = cross_product(axis_a, axis_b);
    size = log_uniform(-8, 2);
    p[0] = center;
    p[1] = add(center, scale(axis_a, size));
    p[2] = add(center,
               scale(add(scale(axis_a, uniform(-0.5, 1.5)), axis_b), size * log_uniform(-3, 0)));
    set_positions(item, p);

    cosine = uniform(0.05, 1.0);
    sine = $sqrt(1.0 - cosine * cosine);
    tangent = unit(add(scale(axis_a, uniform(-1, 1)), scale(axis_b, uniform(-1, 1))));
    d = add(scale(normal, coin() ? cosine : -cosine), scale(tangent, sine));
    set_direction(item, d);

    item.req.w = to_fp32(log_uniform(-12, -2) * (chance(0.1) ? -1.0 : 1.0));
    item.req.gamma = to_fp32(log_uniform(-14, -4) * (coin() ? 1.0 : -1.0));
    item.req.t = to_fp32(log_uniform(-2, 8));
    item.req.secondary = 1;
    item.req.tex_id = pick_texture();

    normals[0] = oct_encode(coin() ? normal : scale(normal, -1.0));
    normals[1] = normals[0];
    normals[2] = normals[0];
    u = '{0.0, 1.0, uniform(-0.5, 1.5)};
    v = '{0.0, 0.0, log_uniform(-3, 0)};
    item.req.rec_addr = new_record_address();
    write_record(item.req.rec_addr, u, v, normals, 0);
    assign_lane(item);
    return item;
  endfunction

  function automatic krl_hit_item next_hit();
    case (knobs.scene)
      krl_knobs::ScenePlane: return plane_hit();
      krl_knobs::SceneMirror: return mirror_hit();
      krl_knobs::SceneMixed: begin
        case ($urandom_range(
            2
        ))
          0: return plane_hit();
          1: return mirror_hit();
          default: return random_triangle();
        endcase
      end
      default: return random_triangle();
    endcase
  endfunction

  // Monotonic group: one geometry and record, |w_hit| rising
  function automatic void monotonic_group(int unsigned size, ref krl_hit_item items[$]);
    krl_hit_item base = random_triangle();
    real w0 = from_fp32(base.req.w);
    real gt = from_fp32(base.req.gamma) * from_fp32(base.req.t);
    real sign = w0 < 0 ? -1.0 : 1.0;
    real step = log_uniform(-8, 0);
    real w;
    base.req.gamma = to_fp32(magnitude(from_fp32(base.req.gamma)) * sign);
    gt = from_fp32(base.req.gamma) * from_fp32(base.req.t);
    for (int k = 0; k < size; k++) begin
      krl_hit_item item = new();
      item.req = base.req;
      w = w0 * (chance(0.2) ? 1.0 : 2.0 ** (step * k));
      item.req.w = to_fp32(w);
      item.group = groups_made;
      item.w_hit_magnitude = magnitude(from_fp32(item.req.w) + gt);
      assign_lane(item);
      items.push_back(item);
    end
    groups_made++;
  endfunction

  // Directed case with its own record and descriptor
  function automatic krl_hit_item directed(krl_hit_req_t req, record_words_t record,
                                           desc_words_t desc);
    krl_hit_item item = new();
    logic [TexIdW-1:0] tex_id = CaseTexBase + TexIdW'(case_tex_next % 4096);
    case_tex_next++;
    item.req = req;
    item.req.tex_id = tex_id;
    memory.write_desc(desc_address(tex_id), desc);
    item.req.rec_addr = new_record_address();
    memory.write_record(item.req.rec_addr, record);
    assign_lane(item);
    return item;
  endfunction
endclass
