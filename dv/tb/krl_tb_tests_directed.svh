// Directed tests of the latency bound, exact cancellation, needle UV maps and range extremes, and
// random hits over the whole FP32 range

// Latency of one measured hit, failing the run if the bound's conditions do not hold
function automatic bit bound_hit(string test, krl_hit_item item, output hit_latency_t result);
  string exclusion;
  result = classify_hit(item);
  exclusion = latency_exclusion(item, result, older_at_accept(item));
  if (latency_trace > 1) print_hit_latency(test, item, result, older_at_accept(item), 1);
  if (exclusion == "") return 1;
  tb_error($sformatf(
           "%s: warp %0d hit outside the bound's conditions, %s", test, item.req.warp, exclusion));
  return 0;
endfunction

// A descriptor fill that releases many warp heads at once, with cached hits of the other warps
// at the head of their warps around the fill's return
bit fill_round_failed = 0;

task automatic fill_round(logic [TexIdW-1:0] cold_tex, logic [TexIdW-1:0] cached_tex,
                          int unsigned released, int offset, int spacing,
                          ref krl_hit_item heads[$]);
  logic [AddrW-1:0] desc_address = scene.desc_address(cold_tex);
  longint unsigned fill_ar, fill_rlast, limit;
  for (int warp = 0; warp < int'(released); warp++) begin
    krl_hit_item item = texture_hit(cold_tex, 0);
    item.req.warp = WarpW'(warp);
    send_queue.push_back(item);
  end

  limit = cycle + 2000;
  while (!desc_reads.exists(desc_address) && cycle < limit) @(posedge clk);
  if (!desc_reads.exists(desc_address)) begin
    tb_error("latency_fill: no descriptor read for the missing texture");
    fill_round_failed = 1;
    drain();
    return;
  end
  fill_ar = desc_reads[desc_address][0].ar_cycle;
  fill_rlast = fill_ar + 64'(desc_mem.fixed_latency);

  // Each head is queued two cycles before the accept it aims at, so it lands within a cycle.
  for (int warp = int'(released); warp < 32; warp++) begin
    int shift = offset + spacing * (warp - int'(released));
    longint target = longint'(fill_rlast) + longint'(shift);
    krl_hit_item item = texture_hit(cached_tex, 0);
    item.req.warp = WarpW'(warp);
    while (longint'(cycle) < target - 2) @(posedge clk);
    send_queue.push_back(item);
    heads.push_back(item);
  end
  drain();
  for (int i = heads.size() - int'(32 - released); i < heads.size(); i++)
    $display(
        "latency_fill: %0d released, fill AR %0d RLAST %0d, warp %0d accepted %0d (%0d from RLAST)",
        released,
        fill_ar,
        desc_reads[desc_address][0].rlast_cycle,
        heads[i].req.warp,
        heads[i].accept_cycle,
        longint'(heads[i].accept_cycle) - longint'(fill_rlast)
    );
endtask

task automatic test_latency_fill();
  logic [TexIdW-1:0] cached_tex = scene.ColdTexBase + 16'h6100;
  logic [TexIdW-1:0] cold_tex = scene.ColdTexBase + 16'h6200;
  krl_hit_item heads[$];
  int unsigned over = 0, measured = 0;
  longint unsigned worst = 0, first_extra = 0;
  knobs.hits = 0;
  latency_record = 1;
  start();
  attr_mem.fixed_latency = 61;
  desc_mem.fixed_latency = 200;

  send_queue.push_back(texture_hit(cached_tex, 0));
  drain();
  scoreboard.keep_returned = 1;

  // First round: 31 warps released, and warp 31 accepted 21 cycles before the fill returns
  fill_round(cold_tex, cached_tex, 31, -21, 0, heads);

  // Offsets around the fill's return, and four heads 6 cycles apart behind 28 released warps
  for (int offset = -60; offset <= 70; offset += 5) begin
    cold_tex++;
    fill_round(cold_tex, cached_tex, 31, offset, 0, heads);
  end
  for (int offset = -40; offset <= 40; offset += 10) begin
    cold_tex++;
    fill_round(cold_tex, cached_tex, 28, offset, 6, heads);
  end
  attr_mem.fixed_latency = 0;
  desc_mem.fixed_latency = 0;

  foreach (heads[i]) begin
    hit_latency_t result;
    if (!bound_hit("latency_fill", heads[i], result)) continue;
    if (i == 0) begin
      first_extra = result.extra;
      $display("latency_fill: first round accepted %0d, AR %0d, RLAST %0d, response %0d",
               heads[i].accept_cycle, attr_reads[heads[i].req.rec_addr].ar_cycle,
               attr_reads[heads[i].req.rec_addr].rlast_cycle, heads[i].response_cycle);
      $display("  %0d after accept, %0d beyond a read of %0d",
               heads[i].response_cycle - heads[i].accept_cycle, result.extra, result.read_latency);
    end
    measured++;
    if (result.extra > worst) worst = result.extra;
    if (result.extra > 40) begin
      over++;
      if (over <= 5) print_hit_latency("latency_fill", heads[i], result, 0, 0);
    end
  end
  $display(
      "FIGURES latency_fill: %0d cached heads, worst %0d cycles beyond the read, first round %0d",
      measured, worst, first_extra);
  if (measured != heads.size() || fill_round_failed)
    tb_error($sformatf("latency_fill: %0d of %0d cached heads measured", measured, heads.size()));
  if (over != 0)
    tb_error($sformatf(
             "latency_fill: %0d of %0d cached heads over 40 cycles beyond the read, worst %0d, first round %0d",
             over,
             measured,
             worst,
             first_extra
             ));
endtask

// Directed hits from FP32 words, each with its own record and a 64 x 64 texture
typedef struct {
  string name;
  fp32_t pos[9];
  fp32_t dir[3];
  fp32_t w;
  fp32_t gamma;
  fp32_t t;
  bit secondary;
  word_t record[9];
} word_case_t;

function automatic void word_request(input word_case_t hit_case, output krl_hit_req_t req,
                                     output record_words_t record, output desc_words_t desc);
  req = '0;
  for (int vertex = 0; vertex < 3; vertex++)
  for (int axis = 0; axis < 3; axis++) req.pos[vertex][axis] = hit_case.pos[3*vertex+axis];
  for (int axis = 0; axis < 3; axis++) req.dir[axis] = hit_case.dir[axis];
  req.w = hit_case.w;
  req.gamma = hit_case.gamma;
  req.t = hit_case.t;
  req.secondary = hit_case.secondary;
  foreach (record[i]) record[i] = i < 9 ? hit_case.record[i] : '0;
  foreach (desc[i]) desc[i] = '0;
  desc[0] = {16'd63, 16'd63};
endfunction

function automatic krl_hit_item word_hit(word_case_t hit_case);
  krl_hit_req_t  req;
  record_words_t record;
  desc_words_t   desc;
  word_request(hit_case, req, record, desc);
  return scene.directed(req, record, desc);
endfunction

// Every field of a returned hit that fails its check, found by putting the expected value in
// place of each failing field in turn. A wrong status or warp ends the list.
function automatic string failing_fields(krl_hit_item item);
  krl_hit_rsp_t seen = item.seen;
  string fields = "";
  for (int round = 0; round < 8; round++) begin
    string reason = scoreboard.model.compare_hit(item.details[0], item.expected[0], seen);
    string field = reason;
    if (reason == "") break;
    foreach (reason[k])
    if (reason[k] == " ") begin
      field = reason.substr(0, k - 1);
      break;
    end
    fields = {fields, fields == "" ? "" : " ", field};
    case (field)
      "lod": seen.lod = item.expected[0].lod;
      "lod_minor": seen.lod_minor = item.expected[0].lod_minor;
      "w_out": seen.w_out = item.expected[0].w_out;
      "gamma_out": seen.gamma_out = item.expected[0].gamma_out;
      "axis": begin
        seen.axis_u = item.expected[0].axis_u;
        seen.axis_v = item.expected[0].axis_v;
      end
      default: break;
    endcase
  end
  return fields;
endfunction

// Sends the hits, then reports every one that differs from the model in one error line, naming
// each hit with the fields that fail.
task automatic run_named(string test, string names[$], krl_hit_item items[$]);
  string failed = "";
  int unsigned count = 0;
  scoreboard.hold_mismatches = 1;
  foreach (items[i]) send_queue.push_back(items[i]);
  drain();
  scoreboard.hold_mismatches = 0;
  foreach (items[i]) begin
    if (!items[i].returned) continue;
    $display("%s: %s returned %s", test, names[i], format_rsp(items[i].seen));
    if (items[i].mismatch == "") continue;
    failed = {failed, count == 0 ? " " : ", ", names[i], " (", failing_fields(items[i]), ")"};
    count++;
  end
  if (count != 0)
    tb_error($sformatf(
             "%s: %0d of %0d hits differ from the model:%s", test, count, items.size(), failed));
endtask

// Expected status of a directed hit from the model itself, before it is sent
function automatic void expect_model_status(string test, string name, krl_hit_item item,
                                            krl_status_e status);
  record_words_t record;
  desc_words_t   desc;
  krl_hit_rsp_t  rsp;
  memory.read_record(item.req.rec_addr, record);
  memory.read_desc(scene.desc_address(item.req.tex_id), desc);
  rsp = scoreboard.model.predict(item.req, record, desc, 0, 0, regs_shadow);
  if (rsp.status != status)
    tb_error($sformatf(
             "%s: the model gives %s status %s, expected %s",
             test,
             name,
             rsp.status.name(),
             status.name()
             ));
endfunction

// Words of a hit, as listed with its case: p0, p1, p2 (x y z each), d, w, gamma, t and then
// record words 0 to 8, in hex and separated by spaces
function automatic word_case_t words_case(string name, string text, bit secondary);
  word_case_t hit_case;
  word_t words[$];
  int start = 0;
  for (int k = 0; k <= text.len(); k++)
  if (k == text.len() || text[k] == " ") begin
    word_t word;
    if (k > start) begin
      void'($sscanf(text.substr(start, k - 1), "%h", word));
      words.push_back(word);
    end
    start = k + 1;
  end
  if (words.size() != 24) $fatal(1, "%s: %0d words, expected 24", name, words.size());
  hit_case.name = name;
  for (int i = 0; i < 9; i++) hit_case.pos[i] = words[i];
  for (int i = 0; i < 3; i++) hit_case.dir[i] = words[9+i];
  hit_case.w = words[12];
  hit_case.gamma = words[13];
  hit_case.t = words[14];
  for (int i = 0; i < 9; i++) hit_case.record[i] = words[15+i];
  hit_case.secondary = secondary;
  return hit_case;
endfunction

// Vertex k of a case, each coordinate rounded to FP32
function automatic void set_position(inout word_case_t hit_case, input int k, input real x,
                                     input real y, input real z);
  hit_case.pos[3*k]   = to_fp32(x);
  hit_case.pos[3*k+1] = to_fp32(y);
  hit_case.pos[3*k+2] = to_fp32(z);
endfunction

// Triangles whose cross product is exactly zero while its products span far more than 2^50
task automatic test_degen_cancel();
  word_case_t cases[$], hit_case;
  string names[$];
  krl_hit_item items[$];
  real high = 1.37 * 2.0 ** 30, low = 2.0 ** -20, huge = 2.0 ** 40, tiny = 2.0 ** -40;
  real far_out = 1.37 * 2.0 ** 38, close_in = 2.0 ** -12;
  knobs.hits = 0;
  start();

  // p1 = p2 far from p0, on a unit cone and UV map
  cases.push_back(words_case(
                  "equal_2e30",
                  {
                    "358e147b b5f70a3d b548f5c3 ceaf5c29 cec0e560 ced26e98 ",
                    "ceaf5c29 cec0e560 ced26e98 3e99999a bf000000 bf4ccccd ",
                    "3f800000 0 3f800000 0 0 3f800000 0 0 3f800000 0 0 0"
                  },
                  1
                  ));
  hit_case = cases[0];
  set_position(hit_case, 0, 1.1 * close_in, -1.3 * close_in, 0.85 * close_in);
  set_position(hit_case, 1, far_out, 0.8 * far_out, -0.9 * far_out);
  set_position(hit_case, 2, far_out, 0.8 * far_out, -0.9 * far_out);
  cases.push_back(hit_case);

  hit_case = cases[0];
  set_position(hit_case, 0, 1.3 * tiny, 0.95 * tiny, -1.1 * tiny);
  set_position(hit_case, 1, -1.5 * huge, 1.25 * huge, 0.9 * huge);
  set_position(hit_case, 2, -1.5 * huge, 1.25 * huge, 0.9 * huge);
  cases.push_back(hit_case);

  hit_case = cases[0];
  set_position(hit_case, 0, -high, 1.1 * high, 1.2 * high);
  set_position(hit_case, 1, low, -1.1 * low, 1.3 * low);
  set_position(hit_case, 2, low, -1.1 * low, 1.3 * low);
  cases.push_back(hit_case);

  hit_case = cases[0];
  set_position(hit_case, 0, low, 1.2 * high, 1.5);
  set_position(hit_case, 1, 1.4 * high, -0.7 * low, 1100.0);
  set_position(hit_case, 2, 1.4 * high, -0.7 * low, 1100.0);
  cases.push_back(hit_case);

  hit_case = cases[0];
  set_position(hit_case, 0, 1.4 * high, -0.7 * high, 1.1 * high);
  set_position(hit_case, 1, 1.4 * high, -0.7 * high, 1.1 * high);
  set_position(hit_case, 2, 1.3 * low, 1.1 * low, -1.7 * low);
  cases.push_back(hit_case);

  // e2 = 2^k e1 and e2 = -4 e1, exact because p0 is zero or shares the coordinate with both
  hit_case = cases[0];
  set_position(hit_case, 0, 0.0, 0.0, 0.0);
  set_position(hit_case, 1, high, 1.1 * low, -1200.0);
  set_position(hit_case, 2, 8.0 * high, 8.8 * low, -9600.0);
  cases.push_back(hit_case);

  hit_case = cases[0];
  set_position(hit_case, 0, 0.0, 0.0, 0.0);
  set_position(hit_case, 1, low, -1.5 * low, 1.25 * low);
  set_position(hit_case, 2, 2.0 ** 20 * low, -1.5 * 2.0 ** 20 * low, 1.25 * 2.0 ** 20 * low);
  cases.push_back(hit_case);

  hit_case = cases[0];
  set_position(hit_case, 0, 0.0, 1.3 * low, 0.0);
  set_position(hit_case, 1, high, 1.3 * low, -1100.0);
  set_position(hit_case, 2, 16.0 * high, 1.3 * low, -17600.0);
  cases.push_back(hit_case);

  hit_case = cases[0];
  set_position(hit_case, 0, 0.0, 0.0, 0.0);
  set_position(hit_case, 1, 1.1 * high, -low, 0.1875);
  set_position(hit_case, 2, -4.4 * high, 4.0 * low, -0.75);
  cases.push_back(hit_case);
  names = '{
      "equal_2e30",
      "equal_2e38",
      "equal_2e80",
      "equal_small_far_p0",
      "equal_mixed_axes",
      "e1_zero",
      "parallel_times_8",
      "parallel_times_2e20",
      "parallel_offset",
      "parallel_minus_4"
  };

  foreach (cases[i]) begin
    krl_hit_item item = word_hit(cases[i]);
    expect_model_status("degen_cancel", names[i], item, KrlStWorldDegen);
    items.push_back(item);
  end
  run_named("degen_cancel", names, items);
endtask

// Needle UV maps, where the major axis is badly conditioned but well defined
typedef krl_ref_model::dd_t dd_t;
krl_ref_model needle_model;

// The image of d projected with B1 and B2 rounded to FP32 before they are used, which is how
// nearly singular maps were seen to go wrong
function automatic void axis_from_rounded(krl_hit_req_t req, real uv[6], output real axis[2]);
  dd_t e1[3], e2[3], d[3], de1, de2, e11, e22, e12, b1, b2, image_u, image_v;
  real scale;
  for (int k = 0; k < 3; k++) begin
    e1[k] = krl_ref_model::dd_difference(from_fp32(req.pos[1][k]), from_fp32(req.pos[0][k]));
    e2[k] = krl_ref_model::dd_difference(from_fp32(req.pos[2][k]), from_fp32(req.pos[0][k]));
    d[k]  = krl_ref_model::dd_of(from_fp32(req.dir[k]));
  end
  de1 = krl_ref_model::dd_dot(d, e1);
  de2 = krl_ref_model::dd_dot(d, e2);
  e11 = krl_ref_model::dd_dot(e1, e1);
  e22 = krl_ref_model::dd_dot(e2, e2);
  e12 = krl_ref_model::dd_dot(e1, e2);
  b1 = krl_ref_model::dd_cross_term(de1, e22, de2, e12);
  b2 = krl_ref_model::dd_cross_term(de2, e11, de1, e12);
  b1 = krl_ref_model::dd_of(from_fp32(krl_ref_model::round_to_fp32(b1.hi, b1.lo)));
  b2 = krl_ref_model::dd_of(from_fp32(krl_ref_model::round_to_fp32(b2.hi, b2.lo)));
  image_u = krl_ref_model::dd_add(
      krl_ref_model::dd_multiply(
          krl_ref_model::dd_difference(uv[2], uv[0]), b1
      ),
      krl_ref_model::dd_multiply(
          krl_ref_model::dd_difference(uv[4], uv[0]), b2)
  );
  image_v = krl_ref_model::dd_add(
      krl_ref_model::dd_multiply(
          krl_ref_model::dd_difference(uv[3], uv[1]), b1
      ),
      krl_ref_model::dd_multiply(
          krl_ref_model::dd_difference(uv[5], uv[1]), b2)
  );
  scale = $sqrt(image_u.hi * image_u.hi + image_v.hi * image_v.hi);
  axis[0] = scale == 0.0 ? 1.0 : image_u.hi / scale;
  axis[1] = scale == 0.0 ? 0.0 : image_v.hi / scale;
endfunction

// A needle map with u0 or v0 2^24 to 2^28 times the other coordinates. d projected lies nearly
// along p2 - p1, so B1 + B2 is a small difference of large terms and so is the image. A map is
// kept when the model checks its components and B1 and B2 rounded to FP32 would move a
// component by more than 2^-6.
function automatic krl_hit_item needle_hit(int unsigned uv_axis);
  for (int attempt = 0; attempt < 20000; attempt++) begin
    krl_scene::vec_t p[3], e1, e2, normal, along, across, d;
    real uv[6], axis_rounded[2], tilt, offset;
    word_case_t hit_case;
    krl_hit_req_t req;
    record_words_t record;
    desc_words_t desc;

    for (int k = 0; k < 3; k++) p[k] = scene.scale(scene.random_unit(), uniform(0.5, 2.0));
    for (int k = 0; k < 3; k++) begin
      hit_case.pos[3*k] = to_fp32(p[k].x);
      hit_case.pos[3*k+1] = to_fp32(p[k].y);
      hit_case.pos[3*k+2] = to_fp32(p[k].z);
      p[k] = scene.vec(
          from_fp32(
              hit_case.pos[3*k]
          ),
          from_fp32(
              hit_case.pos[3*k+1]
          ),
          from_fp32(
              hit_case.pos[3*k+2])
      );
    end
    e1 = scene.sub(p[1], p[0]);
    e2 = scene.sub(p[2], p[0]);
    normal = scene.unit(scene.cross_product(e1, e2));
    along = scene.unit(scene.sub(e1, e2));
    across = scene.cross_product(normal, along);
    tilt = log_uniform(0, 9) * (coin() ? 1.0 : -1.0);
    offset = log_uniform(-34, -22) * (coin() ? 1.0 : -1.0);
    d = scene.add(scene.add(along, scene.scale(normal, tilt)), scene.scale(across, offset));
    hit_case.dir = '{to_fp32(d.x), to_fp32(d.y), to_fp32(d.z)};

    for (int i = 0; i < 6; i++)
    uv[i] = from_fp32(to_fp32(uniform(-1.0, 1.0) * log_uniform(-14, 0)));
    uv[uv_axis] = from_fp32(to_fp32(log_uniform(24, 28) * (coin() ? 1.0 : -1.0)));
    hit_case.name = "needle";
    hit_case.w = to_fp32(log_uniform(-6, 4));
    hit_case.gamma = to_fp32(log_uniform(-12, -6));
    hit_case.t = to_fp32(log_uniform(-2, 6));
    hit_case.secondary = 1;
    for (int i = 0; i < 6; i++) hit_case.record[i] = to_fp32(uv[i]);
    for (int i = 6; i < 9; i++) hit_case.record[i] = '0;

    // Candidates are judged by a model of their own, so the scoreboard's counts stay untouched.
    word_request(hit_case, req, record, desc);
    void'(needle_model.predict(req, record, desc, 0, 0, regs_shadow));
    if (needle_model.last_detail.axis_fixed || !needle_model.last_detail.axis_components ||
        needle_model.last_detail.axis_float64_close == 0)
      continue;
    axis_from_rounded(req, uv, axis_rounded);
    if (magnitude(
            axis_rounded[0] - needle_model.last_detail.axis_u
        ) <= 2.0 ** -6 && magnitude(
            axis_rounded[1] - needle_model.last_detail.axis_v
        ) <= 2.0 ** -6)
      continue;
    $display("needle map in %s0 after %0d draws: axis (%.4f, %.4f), %s (%.4f, %.4f)",
             uv_axis == 0 ? "u" : "v", attempt + 1, needle_model.last_detail.axis_u,
             needle_model.last_detail.axis_v, "with B1 and B2 in FP32", axis_rounded[0],
             axis_rounded[1]);
    return word_hit(hit_case);
  end
  tb_error($sformatf("axis_needle: no needle map found in %s0", uv_axis == 0 ? "u" : "v"));
  return null;
endfunction


task automatic test_axis_needle();
  word_case_t given;
  string names[$];
  krl_hit_item items[$];
  knobs.hits = 0;
  start();
  needle_model = new();
  needle_model.set_cfg(krl_cfg_features(1, 1, 1));

  given = words_case(
      "needle_u0",
      {
        "bda0d451 c8af8c0f 3d3d8e77 bda34c0f 3d52b7b9 3d345b61 bda0d6c4 3d446e0e ",
        "30025cbe 3f1c23c3 b9f4c41a 3c56220e 42782309 b90e9ba3 2ea6c475 cc49c0c4 ",
        "c2d7e941 91f0a94e b7a5734b b96cc77c 004770e9 0 0 0"
      },
      1
  );
  names.push_back("needle_u0");
  items.push_back(word_hit(given));

  // Three maps with a large u0 and three with a large v0
  for (int uv_axis = 0; uv_axis < 2; uv_axis++)
    for (int copy = 0; copy < 3; copy++) begin
      krl_hit_item item = needle_hit(uv_axis);
      if (item == null) continue;
      names.push_back($sformatf("%s0_%0d", uv_axis == 0 ? "u" : "v", copy));
      items.push_back(item);
    end
  if (!Cfg.en_aniso)
    $display("axis_needle: no anisotropic footprint in this build, axis must be zero");
  run_named("axis_needle", names, items);
endtask

// Hits whose intermediates leave the FP32 range
task automatic test_range_extreme();
  word_case_t cases[$];
  string names[$];
  krl_hit_item items[$];
  knobs.hits = 0;
  start();

  // c near 2^142 and cc near 2^284, so the status is OK. The high parts of the edges also
  // cancel in every component of c with the rest below the window.
  cases.push_back(words_case(
                  "c_beyond_fp32",
                  {
                    "ff2aed5b 78837328 c8f8fe5d 811c24b1 c6dea4d1 019830d4 3af955f5 ",
                    "bed2c04b 8004ca05 f8f2bfb2 803e51d2 641caf46 6761bf6f 005e196d ",
                    "410ce20d 475ccee6 86ac0990 e4891041 0d4b6f70 08989d69 0022a18a ",
                    "ae303b76 29c16576 f9f8eaa9"
                  },
                  1
                  ));

  // World scale 2^50 with w_hit near 2^-43, so 2·w_hit/D is near 2^-143
  cases.push_back(words_case(
                  "curvature_below_fp32",
                  {
                    "589b035e 5b030fc3 db302867 589b758a 5b030fc7 db302688 589acace ",
                    "5b030eeb db302496 a67317fb 2a470c32 c67cacfc aa12a62e 0 46b162d5 ",
                    "399e559c ba4b9d93 b9af21dc 3b017ebb bb25452f ba348784 0d256587 ",
                    "0ca4662f 0cc2669b"
                  },
                  1
                  ));

  // World scale 2^-30 with w_hit near 2^82, so 2·w_hit/D is near 2^142
  cases.push_back(words_case(
                  "curvature_above_fp32",
                  {
                    "aed966e7 af1c74eb 2f490091 afbac577 ae5dea53 2f5a3e06 af640099 ",
                    "b05affe8 2f7251af b2d19459 b6bb9c76 d23e74d6 68817d5e 0 440e0160 ",
                    "335f3fa3 b3849821 33834b3c b3a82bb9 337d29fe b33d9698 4eb680a2 ",
                    "4d548011 b17a80a4"
                  },
                  1
                  ));

  // World area near 2^86, so cc and B1, B2 leave the range, secondary clear
  cases.push_back(words_case(
                  "cc_beyond_fp32",
                  {
                    "557ace44 d520fb00 d4aa685d 5526730d d5dfb948 55309a86 5412e1d5 ",
                    "d5e17f32 d5beaee6 3cdcfb41 bd2579ed c95b5e06 65de06c1 0 44655587 ",
                    "bb7aaa77 bbc2436b bc6bf94b bc2760ff 3a6be2b9 bc85ae29 335f8950 ",
                    "3367895a 336e896a"
                  },
                  0
                  ));

  // Coordinates from 2^-110 to 2^80 in one triangle, with c near 2^140
  cases.push_back(words_case(
                  "coordinates_2e-110_to_2e80",
                  {
                    "428307d0 5d6e7ce4 4207f1c0 428311de 088147c2 4207f80f 4283185a ",
                    "c00488fe 67f88a83 3c3e073c bc95e073 3bb44ec8 41c4c09a 3b81b10d ",
                    "40c1eeed 3e6b3cd1 3d358586 3e82052a 3e8ee99c bbb68cbd 3d818631 ",
                    "33a60d20 33930d28 33a10d0d"
                  },
                  1
                  ));

  // Widths, curvature and edge parts beyond FP32
  cases.push_back(plain_cross_case());
  cases.push_back(wide_width_case());
  cases.push_back(low_part_case());
  cases.push_back(large_sliver_case());
  cases.push_back(curvature_overflow_case());
  cases.push_back(curvature_flush_case());
  cases.push_back(width_flush_case());

  foreach (cases[i]) begin
    krl_hit_item item = word_hit(cases[i]);
    expect_model_status("range_extreme", cases[i].name, item, KrlStOk);
    names.push_back(cases[i].name);
    items.push_back(item);
  end
  check_extreme_model(names, items);
  run_named("range_extreme", names, items);
endtask

// A hit from real values that are all FP32 values, with the record's normals given as words
function automatic word_case_t real_case(string name, real p[9], real d[3], real w, real gamma,
                                         real t, real uv[6], word_t normals[3]);
  word_case_t hit_case;
  hit_case.name = name;
  foreach (p[i]) hit_case.pos[i] = to_fp32(p[i]);
  foreach (d[i]) hit_case.dir[i] = to_fp32(d[i]);
  hit_case.w = to_fp32(w);
  hit_case.gamma = to_fp32(gamma);
  hit_case.t = to_fp32(t);
  foreach (uv[i]) hit_case.record[i] = to_fp32(uv[i]);
  foreach (normals[i]) hit_case.record[6+i] = normals[i];
  hit_case.secondary = 1;
  for (int i = 0; i < 9; i++)
  if (from_fp32(hit_case.pos[i]) != p[i]) $fatal(1, "%s: coordinate %0d is not FP32", name, i);
  return hit_case;
endfunction

function automatic void spread_normals(output word_t normals[3]);
  normals[0] = krl_cases::oct_encode(0.0, 0.0, 1.0);
  normals[1] = krl_cases::oct_encode(0.5, 0.0, 1.0);
  normals[2] = krl_cases::oct_encode(0.0, 0.5, 1.0);
endfunction

// c = (0, 0, 2^142) and cc = 2^284 from products that do not cancel, with w_hit = 2^80 and λ
// about 15.2. In c_beyond_fp32 the high parts of the edges cancel in every component of c and
// the rest lies below the sum's window, which is the known issue of a cancelling window.
function automatic word_case_t plain_cross_case();
  real leg = 2.0 ** 71;
  word_t normals[3];
  spread_normals(normals);
  return real_case(
      "c_beyond_fp32_no_cancel",
      '{0.0, 0.0, 0.0, leg, 0.0, 0.0, 0.0, leg, 0.0},
      '{0.25, -0.5, -1.0},
      2.0 ** 80,
      0.0,
      1.0,
      '{0.0, 0.0, 1.0, 0.0, 0.0, 1.0},
      normals
  );
endfunction

// w_hit = 2^195 + 1 and cc = 2^504, both past FP32, with λ about 15.2 in range. w_out is
// +infinity, and γ = 2^95 outweighs the curvature term of about 2^69.
function automatic word_case_t wide_width_case();
  real big = 2.0 ** 126, leg = 2.0 ** -60;
  word_t normals[3];
  spread_normals(normals);
  return real_case(
      "w_hit_beyond_fp32",
      '{0.0, 0.0, 0.0, big, 0.0, 0.0, 0.0, big, 0.0},
      '{0.25, -0.5, -1.0},
      1.0,
      2.0 ** 95,
      2.0 ** 100,
      '{0.0, 0.0, leg, leg / 4.0, leg / 8.0, leg},
      normals
  );
endfunction

// e1x = 2^-103 + 2^-149 splits into 2^-103 and a low part of 2^-149, below the FP32 range.
// c = (0, 0, 2^-49 - 2^-126 - 2^-149), so cc is about 2^-98 and the status is OK. Without the
// low part c_z would be about -2^-126.
function automatic word_case_t low_part_case();
  real tiny = 2.0 ** -126, least = 2.0 ** -149;
  word_t normals[3];
  spread_normals(normals);
  return real_case(
      "edge_low_below_fp32",
      '{-(tiny + least), 0.0, 0.0, 2.0 ** -103 - tiny, 1.0, 0.0, 0.125, 2.0 ** 100, 0.0},
      '{0.5, 0.25, -1.0},
      2.0 ** -4,
      2.0 ** -10,
      1.0,
      '{0.0, 0.0, 1.0, 0.0, 0.0, 1.0},
      normals
  );
endfunction

// A sliver at 2^60 with c = (0, 0, 2^-10). Scaling the positions to the largest coordinate would
// put c below the FP32 range.
function automatic word_case_t large_sliver_case();
  real far_out = 2.0 ** 60;
  word_t normals[3];
  spread_normals(normals);
  return real_case(
      "sliver_at_2e60",
      '{0.0, 0.0, 0.0, far_out, 0.0, 0.0, far_out, 2.0 ** -70, 0.0},
      '{0.5, 0.25, -1.0},
      1.0,
      2.0 ** -10,
      1.0,
      '{0.0, 0.0, 1.0, 0.0, 0.0, 1.0},
      normals
  );
endfunction

// Legs of 2^-30 give κ about 2^29, and with w_hit = 2^110 the term 2κ·w_hit is about 2^140,
// so gamma_out is infinite. λ saturates.
function automatic word_case_t curvature_overflow_case();
  real leg = 2.0 ** -30, uv_leg = 2.0 ** -60;
  word_t normals[3];
  spread_normals(normals);
  return real_case(
      "gamma_out_overflow",
      '{0.0, 0.0, 0.0, leg, 0.0, 0.0, 0.0, leg, 0.0},
      '{0.25, 0.5, -1.0},
      2.0 ** 110,
      0.0,
      1.0,
      '{0.0, 0.0, uv_leg, 0.0, 0.0, uv_leg},
      normals
  );
endfunction

// Legs of 2^100 give κ about 2^-101, and with w_hit = 2^-100 the term is about 2^-200, so
// gamma_out is a zero. λ saturates low.
function automatic word_case_t curvature_flush_case();
  real leg = 2.0 ** 100;
  word_t normals[3];
  spread_normals(normals);
  return real_case(
      "gamma_out_flush",
      '{0.0, 0.0, 0.0, leg, 0.0, 0.0, 0.0, leg, 0.0},
      '{0.25, 0.5, -1.0},
      2.0 ** -100,
      0.0,
      1.0,
      '{0.0, 0.0, 1.0, 0.0, 0.0, 1.0},
      normals
  );
endfunction

// w + γ·t = 2^-138 flushes to zero, so the curvature term vanishes and gamma_out is γ
function automatic word_case_t width_flush_case();
  real leg = 2.0 ** -30;
  word_t normals[3];
  normals[0] = krl_cases::oct_encode(0.0, 0.0, 1.0);
  normals[1] = normals[0];
  normals[2] = krl_cases::oct_encode(0.5, 0.0, 1.0);
  return real_case(
      "w_hit_flush",
      '{0.0, 0.0, 0.0, leg, 0.0, 0.0, 0.0, leg, 0.0},
      '{0.0, 0.0, -1.0},
      2.0 ** -125,
      2.0 ** -138 - 2.0 ** -125,
      1.0,
      '{0.0, 0.0, 1.0, 0.0, 0.0, 1.0},
      normals
  );
endfunction

// The model's values for the cases against the figures the cases were written with, and the
// intermediates each case is meant to take past the FP32 range
function automatic void check_extreme_model(string names[$], krl_hit_item items[$]);
  real gamma_expected[string] = '{
      "curvature_below_fp32": 1.539e-28,
      "curvature_above_fp32": -1.761e32
  };
  real axis_u_expected[string] = '{
      "cc_beyond_fp32": 0.9586,
      "coordinates_2e-110_to_2e80": 0.1026
  };
  real axis_v_expected[string] = '{
      "cc_beyond_fp32": -0.2848,
      "coordinates_2e-110_to_2e80": 0.9947
  };
  string beyond[string] = '{
      "c_beyond_fp32": "c cc",
      "curvature_below_fp32": "F",
      "curvature_above_fp32": "F",
      "cc_beyond_fp32": "cc B",
      "coordinates_2e-110_to_2e80": "c",
      "c_beyond_fp32_no_cancel": "c cc",
      "w_hit_beyond_fp32": "cc w_hit",
      "edge_low_below_fp32": "edge lo",
      "gamma_out_overflow": "F",
      "gamma_out_flush": "F"
  };
  record_words_t record;
  desc_words_t desc;
  krl_hit_rsp_t rsp;
  krl_ref_model model = new();
  model.set_cfg(krl_cfg_features(1, 1, 1));
  foreach (items[i]) begin
    string name = names[i], reported;
    memory.read_record(items[i].req.rec_addr, record);
    memory.read_desc(scene.desc_address(items[i].req.tex_id), desc);
    rsp = model.predict(items[i].req, record, desc, 0, 0, regs_shadow);
    reported = krl_ref_model::range_kind_list(model.last_detail.out_of_range);
    if (hit_window_cancels(items[i].req, record))
      $display("range_extreme: %s also meets the window limit of a cross product", name);
    $display("range_extreme: model for %s: lod %.4f, w_out 0x%h, gamma_out %g within %g, %s", name,
             model.last_lod_exact, rsp.w_out, model.last_detail.gamma_value,
             model.last_detail.gamma_bound, $sformatf("axis (%.4f, %.4f), beyond FP32: %s",
                                                      model.last_detail.axis_u,
                                                      model.last_detail.axis_v, reported));
    if (beyond.exists(name) && !kinds_include(reported, beyond[name]))
      tb_error($sformatf(
               "range_extreme: the model finds %s beyond the FP32 range in %s, written %s",
               reported,
               name,
               beyond[name]
               ));
    if (gamma_expected.exists(
            name
        ) && magnitude(
            model.last_detail.gamma_value - gamma_expected[name]
        ) > 1e-3 * magnitude(
            gamma_expected[name]
        ))
      tb_error($sformatf(
               "range_extreme: model gamma_out %g for %s, written %g",
               model.last_detail.gamma_value,
               name,
               gamma_expected[name]
               ));
    if (axis_u_expected.exists(
            name
        ) && (magnitude(
            model.last_detail.axis_u - axis_u_expected[name]
        ) > 1e-4 || magnitude(
            model.last_detail.axis_v - axis_v_expected[name]
        ) > 1e-4))
      tb_error($sformatf(
               "range_extreme: model axis (%.4f, %.4f) for %s, written (%.4f, %.4f)",
               model.last_detail.axis_u,
               model.last_detail.axis_v,
               name,
               axis_u_expected[name],
               axis_v_expected[name]
               ));
    if (!extreme_figures_hold(name, model, rsp))
      tb_error($sformatf(
               "range_extreme: the model's outputs for %s differ from the written ones", name));
  end
endfunction

// Every space-separated name of wanted is among those of reported
function automatic bit kinds_include(string reported, string wanted);
  string padded = {" ", reported, " "};
  int start = 0;
  for (int k = 0; k <= wanted.len(); k++)
  if (k == wanted.len() || wanted[k] == " ") begin
    string name = {" ", wanted.substr(start, k - 1), " "};
    bit found = 0;
    for (int at = 0; at + name.len() <= padded.len(); at++)
    if (padded.substr(at, at + name.len() - 1) == name) found = 1;
    if (!found) return 0;
    start = k + 1;
  end
  return 1;
endfunction

// Outputs of the added cases, worked out by hand
function automatic bit extreme_figures_hold(string name, krl_ref_model model, krl_hit_rsp_t rsp);
  real nd, lod;
  case (name)
    "w_hit_beyond_fp32": begin
      nd  = -$ln(1.3125) / $ln(2.0) / 2.0;
      lod = 195.0 - nd + (-120.0 + $ln(0.96875) / $ln(2.0)) / 2.0 - 126.0 + 6.0;
      return rsp.w_out == 32'h7f80_0000 && magnitude(
          model.last_lod_exact - lod
      ) < 1e-6 && !krl_ref_model::is_inf(
          rsp.gamma_out
      ) && rsp.gamma_out != 0;
    end
    "c_beyond_fp32_no_cancel": begin
      nd = -$ln(1.3125) / $ln(2.0) / 2.0;
      return magnitude(model.last_lod_exact - (80.0 - nd - 71.0 + 6.0)) < 1e-6;
    end
    "edge_low_below_fp32", "sliver_at_2e60": return rsp.status == KrlStOk && model.last_lod_valid;
    "gamma_out_overflow": return krl_ref_model::is_inf(rsp.gamma_out);
    "gamma_out_flush": return rsp.gamma_out[30:0] == 0;
    "w_hit_flush": return rsp.w_out == 32'h0 && rsp.gamma_out == 32'h80ff_f800;
    default: return 1;
  endcase
endfunction

// Random hits over the whole FP32 range
localparam int unsigned RangeRandomHits = 20000;
localparam int unsigned RangeMinHits = 200;

typedef krl_ref_model::wide_t wide_t;

// a·b - c·d as the block sums it, from the high and low parts of each difference: eight products
// aligned under the largest in a window of 96 bits, whose last place is u. A product with bits
// below u loses them, and with k such products the sum is only held to within k·u
// (*Krump-LOD design*, section Geometry and the special-function unit). A sum smaller than
// 2^24·k·u comes from the operator's second window, so range_random counts these hits and
// needs enough of them.
function automatic bit window_cancels(wide_t a, wide_t b, wide_t c, wide_t d);
  localparam int WindowBits = 96;
  localparam int Unit = krl_ref_model::UnitExponent;
  wide_t parts[4][2], products[8], sum, rest, limit, magnitude_sum, low_mask;
  int exponents[4][2], largest, lost_bits, lost;
  bit present[8];
  wide_t operands[4] = '{a, b, c, d};
  foreach (operands[i]) begin
    void'(krl_ref_model::wide_round(operands[i], Unit, 24, rest));
    parts[i][0] = operands[i] - rest;
    parts[i][1] = rest;
    foreach (parts[i][j])
    exponents[i][j] = parts[i][j] == 0 ? 0 : krl_ref_model::wide_exponent(parts[i][j], Unit);
  end

  largest = -100000;
  sum = '0;
  for (int n = 0; n < 8; n++) begin
    int first = n < 4 ? 0 : 2, high_low = n % 4;
    wide_t x = parts[first][high_low/2], y = parts[first+1][high_low%2];
    products[n] = n < 4 ? x * y : -(x * y);
    present[n]  = x != 0 && y != 0;
    sum += products[n];
    if (present[n] && exponents[first][high_low/2] + exponents[first+1][high_low%2] > largest)
      largest = exponents[first][high_low/2] + exponents[first+1][high_low%2];
  end
  if (largest == -100000) return 0;

  // u in units of 2^-298, the unit of the products
  lost_bits = largest + 2 - WindowBits - 2 * Unit;
  if (lost_bits <= 0) return 0;
  low_mask = (wide_t'(1) <<< lost_bits) - 1;
  lost = 0;
  for (int n = 0; n < 8; n++) if (present[n] && (products[n] & low_mask) != 0) lost++;
  if (lost == 0) return 0;
  limit = wide_t'(lost) <<< (lost_bits + 24);
  magnitude_sum = sum < 0 ? -sum : sum;
  return magnitude_sum < limit;
endfunction

// Any of the three components of c or A_uv meets the window limit
function automatic bit hit_window_cancels(krl_hit_req_t req, record_words_t record);
  wide_t e1[3], e2[3], du1, dv1, du2, dv2;
  for (int axis = 0; axis < 3; axis++) begin
    e1[axis] = krl_ref_model::wide_of(req.pos[1][axis]) - krl_ref_model::wide_of(req.pos[0][axis]);
    e2[axis] = krl_ref_model::wide_of(req.pos[2][axis]) - krl_ref_model::wide_of(req.pos[0][axis]);
  end
  for (int axis = 0; axis < 3; axis++) begin
    int next = (axis + 1) % 3, last = (axis + 2) % 3;
    if (window_cancels(e1[next], e2[last], e1[last], e2[next])) return 1;
  end
  du1 = krl_ref_model::wide_of(record[2]) - krl_ref_model::wide_of(record[0]);
  dv1 = krl_ref_model::wide_of(record[3]) - krl_ref_model::wide_of(record[1]);
  du2 = krl_ref_model::wide_of(record[4]) - krl_ref_model::wide_of(record[0]);
  dv2 = krl_ref_model::wide_of(record[5]) - krl_ref_model::wide_of(record[1]);
  return window_cancels(du1, dv2, du2, dv1);
endfunction

// Biased exponent uniform over 0 to 254, where 0 gives a zero or a denormal
function automatic word_t range_word();
  word_t word = $urandom;
  int unsigned exponent = $urandom_range(254);
  if (exponent == 0 && coin()) return {word[31], 31'h0};
  word[30:23] = 8'(exponent);
  return word;
endfunction

// One hit in 16 keeps its coordinates below 2^-36, so that world areas below 2^-126 occur.
// Everything else is drawn field by field, the vertices independently.
int unsigned range_cancelling = 0;

function automatic krl_hit_item range_hit();
  word_case_t hit_case;
  krl_hit_req_t req;
  record_words_t record;
  desc_words_t desc;
  draw_range_case(hit_case);
  word_request(hit_case, req, record, desc);
  range_cancelling += hit_window_cancels(req, record);
  return word_hit(hit_case);
endfunction

function automatic void draw_range_case(output word_case_t hit_case);
  bit small_world = $urandom_range(15) == 0;
  hit_case.name = "range";
  foreach (hit_case.pos[i]) begin
    hit_case.pos[i] = range_word();
    if (small_world) hit_case.pos[i][30:23] = 8'($urandom_range(90, 1));
  end
  foreach (hit_case.dir[i]) hit_case.dir[i] = range_word();
  hit_case.w = range_word();
  hit_case.gamma = range_word();
  hit_case.t = range_word();
  for (int i = 0; i < 6; i++) hit_case.record[i] = range_word();

  // Normals, some of them sharing an encoding
  for (int i = 6; i < 9; i++) hit_case.record[i] = $urandom;
  if ($urandom_range(7) == 0) hit_case.record[8] = hit_case.record[7];
  if ($urandom_range(7) == 0) hit_case.record[6] = hit_case.record[7];
  hit_case.secondary = $urandom_range(3) != 0;
endfunction

task automatic test_range_random();
  string field_names[6] = '{"status", "lod", "lod_minor", "w_out", "gamma_out", "axis"};
  int unsigned field_count[6], kind_mismatch[krl_ref_model::NumRangeKinds];
  int unsigned differing = 0, in_range_differing = 0;
  krl_ref_model model = scoreboard.model;
  krl_hit_item items[$], first;
  string kinds = "", mismatch_kinds = "";
  knobs.hits = RangeRandomHits;
  knobs.rsp_stall = 0.1;
  start();
  scoreboard.hold_mismatches = 1;
  scoreboard.held_shown_limit = 20;

  // Every hit reads the descriptor of the first, which stays cached.
  first = range_hit();
  items.push_back(first);
  send_queue.push_back(first);
  while (items.size() < knobs.hits) begin
    krl_hit_item item = range_hit();
    item.req.tex_id = first.req.tex_id;
    items.push_back(item);
    send_queue.push_back(item);
    while (send_queue.size() > 200) @(posedge clk);
  end
  drain();
  scoreboard.hold_mismatches = 0;

  // Differing hits by field, and by the intermediates that left the FP32 range
  foreach (items[i]) begin
    string fields;
    if (!items[i].returned || items[i].mismatch == "") continue;
    differing++;
    fields = failing_fields(items[i]);
    foreach (field_names[k]) field_count[k] += kinds_include(fields, field_names[k]);
    for (int kind = 0; kind < krl_ref_model::NumRangeKinds; kind++)
    kind_mismatch[kind] += items[i].details[0].out_of_range[kind];
    if (items[i].details[0].out_of_range != 0) continue;
    in_range_differing++;
    if (in_range_differing <= 10)
      $display(
          "range_random: hit with no intermediate beyond FP32 differs: %s\n  request %s\n  record %p\n  expected %s\n  seen     %s",
          items[i].mismatch,
          format_req(
              items[i].req
          ),
          items[i].record,
          format_rsp(
              items[i].expected[0]
          ),
          format_rsp(
              items[i].seen
          )
      );
  end
  for (int kind = 0; kind < krl_ref_model::NumRangeKinds; kind++)
    mismatch_kinds = {
      mismatch_kinds,
      $sformatf(" %s %0d", krl_ref_model::range_kind_name(kind), kind_mismatch[kind])
    };
  $display("range_random: differing hits by intermediate beyond FP32:%s, none %0d", mismatch_kinds,
           in_range_differing);
  $display("FIGURES range_random: %0d hits, %0d of status 0 and %0d of status 1, beyond FP32:%s",
           items.size(), model.predicted_status[KrlStOk], model.predicted_status[KrlStWorldDegen],
           model.range_counts());
  $display("range_random: %0d hits whose c or A_uv cancels in the first window", range_cancelling);
  if (range_cancelling < RangeMinHits)
    tb_error($sformatf("range_random: only %0d hits cancel in the first window, fewer than %0d",
                       range_cancelling, RangeMinHits));

  // Enough hits of each kind that this build computes, and of both statuses
  for (int kind = 0; kind < krl_ref_model::NumRangeKinds; kind++) begin
    if (!Cfg.en_curvature && kind inside {krl_ref_model::RangeCurvatureSum,
                                          krl_ref_model::RangeCurvatureFactor,
                                          krl_ref_model::RangeCurvatureProduct,
                                          krl_ref_model::RangeNormalProduct})
      continue;
    if (!Cfg.en_aniso && kind inside {krl_ref_model::RangeAxisWeight,
                                      krl_ref_model::RangeAxisImage})
      continue;
    if (model.range_hits[kind] < RangeMinHits)
      kinds = {
        kinds, $sformatf(" %s %0d", krl_ref_model::range_kind_name(kind), model.range_hits[kind])
      };
  end
  if (kinds != "")
    tb_error($sformatf(
             "range_random: fewer than %0d hits beyond the FP32 range for:%s", RangeMinHits, kinds
             ));
  if (model.predicted_status[KrlStOk] < RangeMinHits ||
      model.predicted_status[KrlStWorldDegen] < RangeMinHits)
    tb_error($sformatf(
             "range_random: %0d hits of status 0 and %0d of status 1, fewer than %0d",
             model.predicted_status[KrlStOk],
             model.predicted_status[KrlStWorldDegen],
             RangeMinHits
             ));

  if (differing != 0)
    tb_error($sformatf(
             "range_random: %0d of %0d hits differ from the model, by field: %s %0d, %s %0d, %s %0d, %s %0d, %s %0d, %s %0d",
             differing,
             items.size(),
             field_names[0],
             field_count[0],
             field_names[1],
             field_count[1],
             field_names[2],
             field_count[2],
             field_names[3],
             field_count[3],
             field_names[4],
             field_count[4],
             field_names[5],
             field_count[5]
             ));
endtask
