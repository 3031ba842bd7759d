// Textures and sample streams of krl_smp_tb

// Textures in memory
krl_smp_slot_t textures[$];
logic [15:0] used_regions[$];
longint unsigned texture_bytes_max = 64'd1 << 20;
longint unsigned texture_bytes_total = 0;

// Each texture gets its own 4 GB region, so textures never overlap unless a test places them.
function automatic logic [47:0] alloc_base(longint unsigned bytes);
  logic [15:0] region;
  logic [31:0] offset;
  bit taken;
  do begin
    region = 16'($urandom) & 16'(base_hi_mask());
    taken  = 0;
    foreach (used_regions[i]) taken |= used_regions[i] == region;
  end while (taken);
  used_regions.push_back(region);
  offset = 32'($urandom % (64'h1_0000_0000 - bytes - 64)) & 32'hffff_ffc0;
  return {region, offset};
endfunction

function automatic krl_smp_slot_t texture_fields(krl_smp_format_e format, int unsigned log2_width,
                                                 int unsigned log2_height, int unsigned levels);
  krl_smp_slot_t fields = '0;
  fields.enable = 1'b1;
  fields.format = format;
  fields.log2_width = LogSizeW'(log2_width);
  fields.log2_height = LogSizeW'(log2_height);
  fields.levels = MipLevelW'(levels);
  return smp_limit_slot(fields, Cfg.addr_w);
endfunction

// Lays a texture out in memory at a fresh region, or at base when it is placed
function automatic krl_smp_slot_t make_texture(krl_smp_format_e format, int unsigned log2_width,
                                               int unsigned log2_height, int unsigned levels,
                                               bit placed = 0, logic [47:0] base = '0);
  krl_smp_slot_t   fields = texture_fields(format, log2_width, log2_height, levels);
  longint unsigned bytes = smp_texture_bytes(fields);
  if (!placed) base = alloc_base(bytes);
  fields.base_line = LineAddrW'(base >> 6);
  smp_write_texture(memory, fields);
  texture_bytes_total += bytes;
  textures.push_back(fields);
  return fields;
endfunction

// Random content over a texture's bytes, for a rewrite behind the cache
function automatic void rewrite_texture(krl_smp_slot_t fields);
  longint unsigned base = longint'(fields.base_line) << 6;
  longint unsigned bytes = smp_texture_bytes(fields);
  for (longint unsigned offset = 0; offset < bytes; offset += 64'(BeatBytes)) begin
    beat_t value;
    for (int i = 0; i < BeatWords; i++) value[32*i+:32] = $urandom;
    memory.beats[memory.beat_index(AddrW'(base+offset))] = value;
  end
endfunction

function automatic krl_memory copy_texture(krl_smp_slot_t fields, krl_memory copy);
  longint unsigned base = longint'(fields.base_line) << 6;
  longint unsigned bytes = smp_texture_bytes(fields);
  if (copy == null) copy = new();
  for (longint unsigned offset = 0; offset < bytes; offset += 64'(BeatBytes)) begin
    logic [AddrW-1:0] address = AddrW'(base + offset);
    copy.beats[copy.beat_index(address)] = memory.read_beat(address);
  end
  return copy;
endfunction

function automatic int unsigned level_max(krl_smp_slot_t fields);
  return 32'(fields.log2_width > fields.log2_height ? fields.log2_width : fields.log2_height) + 1;
endfunction

function automatic bit fits(krl_smp_slot_t fields);
  return smp_texture_bytes(fields) <= texture_bytes_max;
endfunction

// A texture of random size, format and level count within the byte budget
function automatic krl_smp_slot_t random_texture();
  krl_smp_format_e format;
  int unsigned log2_width, log2_height, levels;
  krl_smp_slot_t fields;
  int unsigned   shape;
  do begin
    format = krl_smp_format_e'($urandom_range(3));
    shape  = $urandom_range(5);
    case (shape)
      0: begin
        log2_width  = $urandom_range(2);
        log2_height = $urandom_range(2);
      end
      1: begin
        log2_width  = 12;
        log2_height = $urandom_range(4);
      end
      2: begin
        log2_width  = $urandom_range(4);
        log2_height = 12;
      end
      default: begin
        log2_width  = $urandom_range(10);
        log2_height = $urandom_range(10);
      end
    endcase
    levels = $urandom_range(level_max(texture_fields(format, log2_width, log2_height, 1)), 1);
    if (coin()) levels = level_max(texture_fields(format, log2_width, log2_height, 1));
    fields = texture_fields(format, log2_width, log2_height, levels);
  end while (!fits(
      fields
  ));
  return make_texture(format, log2_width, log2_height, levels);
endfunction

// Sampling modes, which leave the layout alone
function automatic krl_smp_slot_t with_modes(krl_smp_slot_t fields, krl_smp_wrap_e wrap_u,
                                             krl_smp_wrap_e wrap_v, int unsigned aniso_log2,
                                             bit mip_linear);
  fields.wrap_u = wrap_u;
  fields.wrap_v = wrap_v;
  fields.aniso_log2 = AnisoW'(aniso_log2);
  fields.mip_linear = mip_linear;
  return fields;
endfunction

function automatic krl_smp_slot_t random_modes(krl_smp_slot_t fields);
  krl_smp_wrap_e wrap_u = krl_smp_wrap_e'($urandom_range(3));
  krl_smp_wrap_e wrap_v = krl_smp_wrap_e'($urandom_range(3));
  int unsigned   aniso_log2 = $urandom_range(4);
  return with_modes(fields, wrap_u, wrap_v, aniso_log2, coin());
endfunction

// CTRL word for the fields, sometimes with values that the register block must limit to them
function automatic logic [31:0] ctrl_word_raw(krl_smp_slot_t fields, bit vary);
  logic [31:0] word = slot_ctrl_word(fields);
  if (!vary) return word;
  if (32'(fields.log2_width) == LogSizeMax && coin()) word[7:4] = 4'($urandom_range(15, 13));
  if (32'(fields.log2_height) == LogSizeMax && coin()) word[11:8] = 4'($urandom_range(15, 13));
  if (32'(fields.levels) == level_max(fields) && coin())
    word[15:12] = 4'($urandom_range(15, level_max(fields)));
  if (fields.levels == 1 && coin()) word[15:12] = 4'h0;
  if (32'(fields.aniso_log2) == AnisoLog2Max && coin()) word[24:22] = 3'($urandom_range(7, 4));
  word[3:1]   = 3'($urandom);
  word[31:26] = 6'($urandom);
  return word;
endfunction

// Program a slot and check that the register block's limits give the intended fields
task automatic set_slot(int unsigned slot, krl_smp_slot_t fields, bit vary = 1);
  program_slot(slot, fields, ctrl_word_raw(fields, vary));
  @(posedge clk);
  if (slot_shadow[slot] != fields)
    tb_error(
        $sformatf(
        "slot %0d: limited fields %p differ from the texture %p", slot, slot_shadow[slot], fields));
endtask

task automatic disable_slot(int unsigned slot);
  apb_write(SmpRegSlot + ApbAddrW'(slot * SmpSlotStride), slot_ctrl_reg[slot] & ~32'h1);
endtask

// Coordinates
function automatic fp32_t edge_coordinate();
  int unsigned pick = $urandom_range(9);
  case (pick)
    0: return 32'h0000_0000;
    1: return 32'h3f80_0000;  // 1
    2: return 32'hbf80_0000;  // -1
    3: return 32'h4000_0000;  // 2
    4: return 32'h3f7f_ffff;  // 1 - 2^-24
    5: return 32'h3380_0000;  // 2^-24
    6: return 32'hb380_0000;  // -2^-24
    7: return 32'h3f80_0001;  // 1 + 2^-23
    8: return 32'h3fff_ffff;  // 2 - 2^-23
    default: return 32'h8000_0000;  // -0
  endcase
endfunction

function automatic fp32_t random_coordinate(bit allow_special);
  int unsigned pick = $urandom_range(999);
  if (pick < 550) return to_fp32(uniform(-0.3, 1.3));
  if (pick < 700) return to_fp32(uniform(-5.0, 5.0));
  if (pick < 790) return edge_coordinate();
  if (pick < 900) return fp32_power(coin(), $urandom_range(127, 20), chance(0.3));
  if (pick < 950) return fp32_power(coin(), -int'($urandom_range(126, 1)), chance(0.3));
  if (pick < 970) return {1'b0 ^ coin(), 8'h00, 23'($urandom)};  // subnormal or zero
  if (pick < 985 || !allow_special) return to_fp32(uniform(0.0, 1.0));
  pick = $urandom_range(2);
  case (pick)
    0: return {coin(), 8'hff, 23'h0};  // infinity
    1: return {coin(), 8'hff, 1'b1, 22'($urandom)};  // quiet NaN
    default: return {coin(), 8'hff, 1'b0, 22'($urandom) | 22'h1};  // signalling NaN
  endcase
endfunction

// Footprints
typedef enum int {
  FootIsotropic,
  FootAnisotropic,
  FootMinorAbove,
  FootExtreme
} footprint_e;

function automatic footprint_e random_footprint();
  int unsigned pick = $urandom_range(99);
  if (pick < 40) return FootIsotropic;
  if (pick < 85) return FootAnisotropic;
  if (pick < 95) return FootMinorAbove;
  return FootExtreme;
endfunction

function automatic void random_axis(krl_smp_item item);
  real angle = uniform(0.0, 6.283185307179586);
  if (chance(0.1)) begin
    item.req.axis_u = SmpAxisW'($urandom);
    item.req.axis_v = SmpAxisW'($urandom);
  end else begin
    item.req.axis_u = axis_code($cos(angle));
    item.req.axis_v = axis_code($sin(angle));
  end
endfunction

function automatic void random_lod(krl_smp_item item, krl_smp_slot_t fields, footprint_e footprint);
  real center = uniform(-2.5, real'(fields.levels) + 1.5);
  case (footprint)
    FootIsotropic: begin
      item.req.lod = lod_code(center);
      item.req.lod_minor = item.req.lod;
    end
    FootAnisotropic: begin
      item.req.lod = lod_code(center + uniform(0.0, 5.0));
      item.req.lod_minor = lod_code(center);
    end
    FootMinorAbove: begin
      item.req.lod = lod_code(center);
      item.req.lod_minor = lod_code(center + uniform(0.004, 3.0));
    end
    default: begin
      item.req.lod = SmpLodW'($urandom);
      item.req.lod_minor = coin() ? SmpLodW'($urandom) :
          item.req.lod - SmpLodW'($urandom_range(1200));
    end
  endcase
endfunction

function automatic krl_smp_item random_sample(int unsigned slot, bit allow_special = 1);
  krl_smp_item item = new();
  item.req.slot = SlotW'(slot);
  item.req.u = random_coordinate(allow_special);
  item.req.v = random_coordinate(allow_special);
  random_lod(item, slot_shadow[slot], random_footprint());
  random_axis(item);
  return item;
endfunction

// Coherent stream: a row-by-row scan of a rotated grid at a fixed footprint, so that neighbours
// share lines
function automatic void queue_scan(int unsigned slot, real u0, real v0, real step, real angle,
                                   int unsigned columns, int unsigned rows, real lod,
                                   real lod_minor);
  real du = step * $cos(angle), dv = step * $sin(angle);
  for (int unsigned row = 0; row < rows; row++) begin
    for (int unsigned column = 0; column < columns; column++) begin
      krl_smp_item item = new();
      item.req.slot = SlotW'(slot);
      item.req.u = to_fp32(u0 + real'(column) * du - real'(row) * dv);
      item.req.v = to_fp32(v0 + real'(column) * dv + real'(row) * du);
      item.req.lod = lod_code(lod);
      item.req.lod_minor = lod_code(lod_minor);
      item.req.axis_u = axis_code($cos(angle));
      item.req.axis_v = axis_code($sin(angle));
      queue_sample(item);
    end
  end
endfunction

// A scan at a random place, direction and footprint
function automatic void queue_random_scan(int unsigned slot, real step, int unsigned columns,
                                          int unsigned rows, real lod_high);
  real u0 = uniform(0.0, 1.0);
  real v0 = uniform(0.0, 1.0);
  real angle = uniform(0.0, 6.28);
  real lod = uniform(-1.0, lod_high);
  real lod_minor = uniform(-1.0, 1.0);
  queue_scan(slot, u0, v0, step, angle, columns, rows, lod, lod_minor);
endfunction

// Textured plane
// The plane y = 0 is seen from a pinhole camera at height 1, pitched down, scanned row by row.
// The footprint follows Krump-LOD's formula for a cone of spread γ and no width at the eye:
// λ = log2(w_hit) − log2|n·d| + ½·log2(texel area / world area) + ½·log2(W·H), with w_hit = γ·t,
// n·d the cosine at the hit and texel over world area 1 / repeat², for the major axis along the
// ray's trace on the plane. The minor axis is not stretched by the incidence, so
// λ_minor = λ + log2|n·d|.
int unsigned plane_samples = 0;
real plane_lod_low = 1.0e9;
real plane_lod_high = -1.0e9;

function automatic void queue_plane(int unsigned slot, int unsigned columns, int unsigned rows,
                                    real fov, real pitch, real world_repeat, real yaw);
  krl_smp_slot_t fields = slot_shadow[slot];
  real spread = fov / real'(columns);
  real texel_scale = 0.5 * $ln(real'(1 << (fields.log2_width + fields.log2_height))) / $ln(2.0);
  plane_samples = 0;
  for (int unsigned row = 0; row < rows; row++) begin
    for (int unsigned column = 0; column < columns; column++) begin
      real x = (real'(column) + 0.5) / real'(columns) * 2.0 - 1.0;
      real y = 1.0 - (real'(row) + 0.5) / real'(rows) * 2.0;
      real aspect = real'(rows) / real'(columns);
      real tan_half = $tan(fov / 2.0);
      // Camera ray, pitched down about x, then turned about y
      real cx = x * tan_half, cy = y * tan_half * aspect, cz = 1.0;
      real dy = cy * $cos(pitch) - cz * $sin(pitch);
      real dz0 = cy * $sin(pitch) + cz * $cos(pitch);
      real dx = cx * $cos(yaw) + dz0 * $sin(yaw);
      real dz = -cx * $sin(yaw) + dz0 * $cos(yaw);
      real length = $sqrt(dx * dx + dy * dy + dz * dz);
      real t, n_dot_d, lod, trace;
      krl_smp_item item;
      dx /= length;
      dy /= length;
      dz /= length;
      if (dy > -0.02) continue;
      t = 1.0 / -dy;
      n_dot_d = -dy;
      lod = $ln(spread * t) / $ln(2.0) - $ln(n_dot_d) / $ln(2.0) - $ln(world_repeat) / $ln(2.0) +
          texel_scale;
      trace = $sqrt(dx * dx + dz * dz);
      item = new();
      item.req.slot = SlotW'(slot);
      item.req.u = to_fp32(dx * t / world_repeat);
      item.req.v = to_fp32(dz * t / world_repeat);
      item.req.lod = lod_code(lod);
      item.req.lod_minor = lod_code(lod + $ln(n_dot_d) / $ln(2.0));
      item.req.axis_u = axis_code(trace > 1.0e-6 ? dx / trace : 1.0);
      item.req.axis_v = axis_code(trace > 1.0e-6 ? dz / trace : 0.0);
      if (lod < plane_lod_low) plane_lod_low = lod;
      if (lod > plane_lod_high) plane_lod_high = lod;
      queue_sample(item);
      plane_samples++;
    end
  end
endfunction
