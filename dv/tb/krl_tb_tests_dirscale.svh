// Direction scale test of krl_tb

localparam int Fp32Bias = 127;
localparam int Fp32MaxField = 254;

// Every hit sent with d times 2^k, and the direction the block scales each copy to
krl_hit_item scaled_items[$];
int scaled_powers[$];
string scaled_keys[$];
krl_hit_item scaled_references[string];
bit scaled_side_undecided[string];
int unsigned scaled_groups = 0;

// x times 2^k, exact, with results under the normal range encoded as denormals or zero
function automatic fp32_t fp32_times_pow2(fp32_t x, int k);
  int field;
  logic [23:0] significand;
  if (x[30:23] == 0) return x;
  field = int'(x[30:23]) + k;
  if (field > Fp32MaxField) $fatal(1, "dir_scale: %h times 2^%0d is not finite", x, k);
  if (field >= 1) return {x[31], 8'(field), x[22:0]};
  if (1 - field >= 24) return {x[31], 31'h0};
  significand = {1'b1, x[22:0]};
  return {x[31], 8'h0, 23'(significand >> (1 - field))};
endfunction

// Direction after screening and the block's power-of-two scaling, which puts the largest
// component in [1, 2) and zeroes anything more than 126 binades below it
function automatic bit scaled_direction(fp32_t [2:0] dir, output fp32_t [2:0] scaled);
  int largest = 0;
  bit [2:0] kept;
  kept = krl_ref_model::direction_kept(dir);
  for (int axis = 0; axis < 3; axis++)
  if (int'(dir[axis][30:23]) > largest) largest = int'(dir[axis][30:23]);
  for (int axis = 0; axis < 3; axis++) begin
    if (!kept[axis]) scaled[axis] = {dir[axis][31], 31'h0};
    else
      scaled[axis] = {
        dir[axis][31], 8'(int'(dir[axis][30:23]) - largest + Fp32Bias), dir[axis][22:0]
      };
  end
  return largest != 0;
endfunction

// Inside this band of the curvature side test either sign of κ is allowed.
function automatic bit side_undecided(krl_hit_item item);
  record_words_t words;
  real normal[3], side_sum[3], side, length;
  memory.read_record(item.req.rec_addr, words);
  side_sum = '{0.0, 0.0, 0.0};
  for (int k = 0; k < 3; k++) begin
    krl_ref_model::oct_decode(words[6+k], normal);
    for (int axis = 0; axis < 3; axis++) side_sum[axis] += normal[axis];
  end
  side   = 0.0;
  length = 0.0;
  for (int axis = 0; axis < 3; axis++) begin
    side += side_sum[axis] * krl_ref_model::to_real(item.req.dir[axis]);
    length += krl_ref_model::to_real(item.req.dir[axis]) ** 2;
  end
  return magnitude(side) <= 3.0 * 2.0 ** -16 * $sqrt(length);
endfunction

// Powers that take the largest component to both ends of the normal range, carry |d| across
// 2^-63 and 2^64, and push each smaller component just under the normal range
function automatic void scale_powers(fp32_t [2:0] dir, ref int powers[$]);
  int largest = 0, candidates[$], field, k_min, k_max;
  bit taken[int];
  for (int axis = 0; axis < 3; axis++) begin
    field = int'(dir[axis][30:23]);
    if (field == 0) continue;
    if (field > largest) largest = field;
    candidates.push_back(1 - field);
    candidates.push_back(-field);
  end
  k_min = 1 - largest;
  k_max = Fp32MaxField - largest;
  candidates = {
    candidates,
    k_min,
    k_min + 1,
    -100,
    -65 - (largest - Fp32Bias),
    -64 - (largest - Fp32Bias),
    -63 - (largest - Fp32Bias),
    -64,
    -63,
    0,
    63,
    64,
    64 - (largest - Fp32Bias),
    100,
    k_max - 1,
    k_max,
    int'($urandom_range(k_max - k_min)) + k_min
  };
  powers.delete();
  foreach (candidates[i]) begin
    if (candidates[i] < k_min || candidates[i] > k_max || taken.exists(candidates[i])) continue;
    taken[candidates[i]] = 1;
    powers.push_back(candidates[i]);
  end
  powers.sort();
endfunction

// Sends the hit and its copies, each followed by its scaled direction when that is new
function automatic void queue_scaled(krl_hit_item base, int powers[$]);
  krl_hit_item item, reference;
  fp32_t [2:0] scaled;
  string key;
  foreach (powers[i]) begin
    if (powers[i] == 0) begin
      item = base;
    end else begin
      item = new();
      item.req = base.req;
      for (int axis = 0; axis < 3; axis++)
      item.req.dir[axis] = fp32_times_pow2(base.req.dir[axis], powers[i]);
      scene.assign_lane(item);
    end
    send_queue.push_back(item);
    scaled_items.push_back(item);
    scaled_powers.push_back(powers[i]);
    if (!scaled_direction(item.req.dir, scaled)) begin
      scaled_keys.push_back("");
      continue;
    end
    key = $sformatf("%0d %h", scaled_groups, scaled);
    scaled_keys.push_back(key);
    if (scaled_references.exists(key)) continue;
    if (item.req.dir == scaled) begin
      reference = item;
    end else begin
      reference = new();
      reference.req = item.req;
      reference.req.dir = scaled;
      scene.assign_lane(reference);
      send_queue.push_back(reference);
    end
    scaled_references[key] = reference;
    scaled_side_undecided[key] = side_undecided(reference);
  end
  scaled_groups++;
endfunction

// The directed hit that left the FP32 range of d·d before the block scaled d
function automatic krl_hit_item tiny_direction_hit();
  krl_hit_req_t req;
  record_words_t record;
  desc_words_t desc;
  logic [31:0] normal = krl_cases::oct_encode(1.0, 0.0, 0.0);
  req = '0;
  req.secondary = 1;
  krl_cases::set_vertex(req, 0, 0.0, 0.0, 0.0);
  krl_cases::set_vertex(req, 1, 0.0, 1.0, 0.0);
  krl_cases::set_vertex(req, 2, 0.0, 0.0, 1.0);
  krl_cases::set_dir(req, krl_cases::pow2(-120), 0.0, 0.0);
  krl_cases::set_cone(req, 1.0, 0.0, 1.0);
  foreach (record[i]) record[i] = '0;
  record[2] = krl_cases::f32(1.0);
  record[5] = krl_cases::f32(1.0);
  for (int k = 0; k < 3; k++) record[6+k] = normal;
  foreach (desc[i]) desc[i] = '0;
  return scene.directed(req, record, desc);
endfunction

// Generic triangle with components 126 and 127 binades below the largest, or with the triangle
// normal across the largest one so that only the zeroed component would meet it
function automatic krl_hit_item wide_direction_hit(bit across);
  krl_hit_req_t  req;
  record_words_t record;
  desc_words_t   desc;
  krl_cases::base(0, req, record, desc);
  if (across) begin
    krl_cases::set_vertex(req, 0, 0.0, 0.0, 0.0);
    krl_cases::set_vertex(req, 1, 0.0, 0.0, 1.0);
    krl_cases::set_vertex(req, 2, 1.0, 0.0, 0.0);
    krl_cases::set_dir(req, 1.5 * krl_cases::pow2(100), -1.25 * krl_cases::pow2(-30), 0.0);
  end else begin
    krl_cases::set_dir(req, 1.5 * krl_cases::pow2(100), 1.25 * krl_cases::pow2(-26),
                       -1.75 * krl_cases::pow2(-27));
  end
  return scene.directed(req, record, desc);
endfunction

// Each copy against the hit with its scaled direction
function automatic string scale_difference(krl_hit_rsp_t reference, krl_hit_rsp_t seen,
                                           bit side_free);
  if (seen.status != reference.status)
    return $sformatf("status 0x%h, unscaled 0x%h", seen.status, reference.status);
  if (seen.lod != reference.lod || seen.lod_minor != reference.lod_minor)
    return $sformatf(
        "lod %h minor %h, unscaled %h %h",
        {
          2'b00, seen.lod
        },
        {
          2'b00, seen.lod_minor
        },
        {
          2'b00, reference.lod
        },
        {
          2'b00, reference.lod_minor
        }
    );
  if (seen.axis_u != reference.axis_u || seen.axis_v != reference.axis_v)
    return $sformatf(
        "axis %h %h, unscaled %h %h", seen.axis_u, seen.axis_v, reference.axis_u, reference.axis_v
    );
  if (seen.w_out != reference.w_out)
    return $sformatf("w_out %h, unscaled %h", seen.w_out, reference.w_out);
  if (seen.gamma_out != reference.gamma_out && !side_free)
    return $sformatf("gamma_out %h, unscaled %h", seen.gamma_out, reference.gamma_out);
  return "";
endfunction

function automatic void check_scaled();
  krl_hit_item item, reference;
  fp32_t [2:0] flushed;
  string reason;
  int unsigned compared = 0, with_flush = 0, below_63 = 0, above_64 = 0, side_free = 0;
  real length;
  foreach (scaled_items[i]) begin
    item = scaled_items[i];
    if (scaled_keys[i] == "") begin
      tb_error($sformatf("dir_scale: copy at 2^%0d has a zero direction", scaled_powers[i]));
      continue;
    end
    reference = scaled_references[scaled_keys[i]];
    if (!item.returned || !reference.returned) continue;
    if (reference == item) continue;
    reason = scale_difference(reference.seen, item.seen, scaled_side_undecided[scaled_keys[i]]);
    if (reason != "") begin
      tb_error($sformatf(
               "dir_scale: copy at 2^%0d differs: %s\n  request  %s\n  scaled   %s\n  seen     %s",
               scaled_powers[i],
               reason,
               format_req(
                   item.req
               ),
               format_req(
                   reference.req
               ),
               format_rsp(
                   item.seen
               )
               ));
      continue;
    end
    compared++;
    for (int axis = 0; axis < 3; axis++) flushed[axis] = krl_ref_model::flush(item.req.dir[axis]);
    if (flushed != item.req.dir) with_flush++;
    length = 0.0;
    for (int axis = 0; axis < 3; axis++) length += krl_ref_model::to_real(flushed[axis]) ** 2;
    if ($sqrt(length) < 2.0 ** -63) below_63++;
    if ($sqrt(length) >= 2.0 ** 64) above_64++;
    if (scaled_side_undecided[scaled_keys[i]] && reference.seen.gamma_out != item.seen.gamma_out)
      side_free++;
  end
  $display("dir_scale: %0d groups, %0d copies, %0d scaled directions", scaled_groups,
           scaled_items.size(), scaled_references.size());
  $display(
      "dir_scale: %0d copies equal to their scaled hit, %0d with |d| below 2^-63, %0d at 2^64 or above",
      compared, below_63, above_64);
  $display("dir_scale: %0d copies with a component flushed, %0d gamma_out allowed to differ",
           with_flush, side_free);
  if (compared < scaled_items.size() / 2 || with_flush == 0 || below_63 == 0 || above_64 == 0)
    tb_error("dir_scale: too few copies compared at the ends of the range");
endfunction

task automatic test_dir_scale();
  krl_hit_item base, tiny;
  int powers[$];
  knobs.hits = 200;
  knobs.rsp_stall = 0.1;
  start();

  // Directed hits
  tiny = tiny_direction_hit();
  scale_powers(tiny.req.dir, powers);
  queue_scaled(tiny, powers);
  for (int across = 0; across < 2; across++) begin
    base = wide_direction_hit(across != 0);
    scale_powers(base.req.dir, powers);
    queue_scaled(base, powers);
  end

  // Random triangles over the accuracy range, and mirror hits for the side test
  for (int i = 0; i < knobs.hits; i++) begin
    base = i % 4 == 3 ? scene.mirror_hit() : scene.random_triangle();
    scale_powers(base.req.dir, powers);
    queue_scaled(base, powers);
    while (send_queue.size() > 200) @(posedge clk);
  end
  drain();
  check_scaled();
  $display("dir_scale: d = (2^-120, 0, 0) returned status %s lod %h", tiny.seen.status.name(), {
           2'b00, tiny.seen.lod});
endtask
