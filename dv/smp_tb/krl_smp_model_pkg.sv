// Reference model of the texture sampler, one sample at a time
package krl_smp_model_pkg;
  import krl_pkg::*;
  import krl_smp_pkg::*;
  import krl_tb_pkg::*;

  // Slot limits at register write
  function automatic krl_smp_slot_t smp_limit_slot(krl_smp_slot_t raw,
                                                   int unsigned addr_w = SmpAddrMaxW);
    krl_smp_slot_t slot = raw;
    int unsigned   width_log2;
    int unsigned   height_log2;
    int unsigned   level_max;

    width_log2 = 32'(slot.log2_width) > LogSizeMax ? LogSizeMax : 32'(slot.log2_width);
    height_log2 = 32'(slot.log2_height) > LogSizeMax ? LogSizeMax : 32'(slot.log2_height);
    slot.log2_width = LogSizeW'(width_log2);
    slot.log2_height = LogSizeW'(height_log2);
    level_max = (width_log2 > height_log2 ? width_log2 : height_log2) + 1;
    if (slot.levels == 0) slot.levels = 1;
    if (32'(slot.levels) > level_max) slot.levels = MipLevelW'(level_max);
    if (32'(slot.aniso_log2) > AnisoLog2Max) slot.aniso_log2 = AnisoW'(AnisoLog2Max);

    // Base bits at and above addr_w read zero
    for (int bit_index = 0; bit_index < LineAddrW; bit_index++)
    if (bit_index + LineBytesW >= addr_w) slot.base_line[bit_index] = 1'b0;
    return slot;
  endfunction

  // Texel size and tile shape
  function automatic int unsigned smp_texel_bytes(krl_smp_format_e format);
    case (format)
      KrlSmpR8:  return 1;
      KrlSmpRg8: return 2;
      default:   return 4;
    endcase
  endfunction

  function automatic int unsigned smp_tile_w(krl_smp_format_e format);
    return smp_texel_bytes(format) == 4 ? 2 : 3;
  endfunction

  function automatic int unsigned smp_tile_h(krl_smp_format_e format);
    return smp_texel_bytes(format) == 1 ? 3 : 2;
  endfunction

  function automatic int unsigned smp_max0(int value);
    return value > 0 ? value : 0;
  endfunction

  // Level sizes, log2
  function automatic int unsigned smp_level_w(krl_smp_slot_t slot, int unsigned level);
    return smp_max0(int'(slot.log2_width) - int'(level));
  endfunction

  function automatic int unsigned smp_level_h(krl_smp_slot_t slot, int unsigned level);
    return smp_max0(int'(slot.log2_height) - int'(level));
  endfunction

  // Lines of one level, and tiles across it
  function automatic longint unsigned smp_level_lines(krl_smp_slot_t slot, int unsigned level);
    int unsigned across = smp_max0(int'(smp_level_w(slot, level)) - int'(smp_tile_w(slot.format)));
    int unsigned down = smp_max0(int'(smp_level_h(slot, level)) - int'(smp_tile_h(slot.format)));
    return longint'(1) << (across + down);
  endfunction

  function automatic longint unsigned smp_level_start(krl_smp_slot_t slot, int unsigned level);
    longint unsigned line = longint'(slot.base_line);
    for (int unsigned i = 0; i < level; i++) line += smp_level_lines(slot, i);
    return line;
  endfunction

  function automatic longint unsigned smp_texture_bytes(krl_smp_slot_t slot);
    longint unsigned lines = 0;
    for (int unsigned i = 0; i < slot.levels; i++) lines += smp_level_lines(slot, i);
    return 64 * lines;
  endfunction

  // Byte address of texel (x, y) of a level, both inside the level
  function automatic longint unsigned smp_texel_address(krl_smp_slot_t slot, int unsigned level,
                                                        longint x, longint y);
    int unsigned tw = smp_tile_w(slot.format);
    int unsigned th = smp_tile_h(slot.format);
    int unsigned across = smp_max0(int'(smp_level_w(slot, level)) - int'(tw));
    longint unsigned line;
    longint unsigned in_line;

    line = smp_level_start(slot, level) + ((y >> th) << across) + (x >> tw);
    in_line = smp_texel_bytes(slot.format) * (((y % (1 << th)) << tw) + (x % (1 << tw)));
    return 64 * line + in_line;
  endfunction

  function automatic void smp_write_texture(krl_memory mem, krl_smp_slot_t slot);
    longint unsigned first = 64 * longint'(slot.base_line);
    longint unsigned bytes = smp_texture_bytes(slot);
    beat_t beat;

    for (longint unsigned offset = 0; offset < bytes; offset += 64'(BeatBytes)) begin
      for (int word = 0; word < BeatWords; word++) beat[32*word+:32] = $urandom;
      mem.beats[mem.beat_index(AddrW'(first+offset))] = beat;
    end
  endfunction

  // Constant tables
  function automatic longint smp_exp_table(int unsigned index);
    return longint'($floor(65536.0 * $pow(2.0, real'(index) / 256.0) + 0.5));
  endfunction

  function automatic longint smp_srgb_table(int unsigned code);
    real x = real'(code) / 255.0;
    real linear = x <= 0.04045 ? x / 12.92 : $pow((x + 0.055) / 1.055, 2.4);
    return longint'($floor(65536.0 * linear + 0.5));
  endfunction

  // Floor division and modulo, never negative for a positive divisor
  function automatic longint smp_floor_div(longint a, longint b);
    longint quotient = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) quotient--;
    return quotient;
  endfunction

  function automatic longint smp_mod(longint a, longint b);
    return a - b * smp_floor_div(a, b);
  endfunction

  // floor(u * 2^shift) for an FP32 u below 2^24 in magnitude
  function automatic longint smp_fp32_floor_scaled(fp32_t u, int shift);
    longint mant;
    int exponent;
    int total;

    mant = longint'(u[22:0]);
    if (u[30:23] == 0) exponent = -149;
    else begin
      mant += longint'(1) << 23;
      exponent = int'(u[30:23]) - 150;
    end
    if (u[31]) mant = -mant;

    total = exponent + shift;
    if (total >= 0) return mant << total;
    if (-total >= 40) return mant < 0 ? -1 : 0;
    return mant >>> (-total);
  endfunction

  // Centre X of a level in 1/256 texels, with the wrap mode's reduction of u
  function automatic longint smp_center(fp32_t u, krl_smp_wrap_e wrap, int unsigned size_log2);
    int shift = size_log2 + SubW;
    int unsigned exponent = 32'(u[30:23]);
    bit above_two = exponent > 128 || (exponent == 128 && u[22:0] != 0);
    bit above_one = exponent > 127 || (exponent == 127 && u[22:0] != 0);
    longint scaled;

    case (wrap)
      KrlSmpRepeat, KrlSmpMirror: begin
        // u mod P scaled is floor(u * 2^shift) mod (P * 2^shift), and an exponent past the
        // period leaves nothing of it.
        int period_log2 = shift + (wrap == KrlSmpMirror ? 1 : 0);
        if (exponent >= 150 + (wrap == KrlSmpMirror ? 1 : 0)) scaled = 0;
        else scaled = smp_mod(smp_fp32_floor_scaled(u, shift), longint'(1) << period_log2);
      end
      default: begin
        if (above_two && !u[31]) scaled = longint'(2) << shift;
        else if (above_one && u[31]) scaled = -(longint'(1) << shift);
        else scaled = smp_fp32_floor_scaled(u, shift);
      end
    endcase
    return scaled - 128;
  endfunction

  // Half step in 2^-16 texels, rounded toward zero
  function automatic longint smp_half_step(logic signed [SmpAxisW-1:0] axis, longint exp_entry,
                                           int shift);
    longint scaled_axis = (axis < 0 ? -longint'(axis) : longint'(axis)) * exp_entry;
    if (shift >= 0) scaled_axis = scaled_axis << shift;
    else scaled_axis = scaled_axis >> (-shift);
    return axis < 0 ? -scaled_axis : scaled_axis;
  endfunction

  // Texel coordinate after wrapping; border set outside a clamp-to-border level
  function automatic longint smp_wrap_texel(longint t, krl_smp_wrap_e wrap, int unsigned size_log2,
                                            output bit border);
    longint size = longint'(1) << size_log2;
    longint mirrored;

    border = 1'b0;
    case (wrap)
      KrlSmpRepeat: return smp_mod(t, size);
      KrlSmpMirror: begin
        mirrored = smp_mod(t, 2 * size);
        return mirrored < size ? mirrored : 2 * size - 1 - mirrored;
      end
      KrlSmpEdge:   return t < 0 ? 0 : (t > size - 1 ? size - 1 : t);
      default: begin
        border = t < 0 || t >= size;
        return border ? -1 : t;
      end
    endcase
  endfunction

  // Probe position along one axis: centre X, half step, probe offset c
  function automatic void smp_position(
      longint center, longint step, int offset, krl_smp_wrap_e wrap, int unsigned size_log2,
      output longint position, output longint texel, output int unsigned fraction);
    longint sub;

    position = 256 * center + offset * step;
    if (wrap == KrlSmpRepeat) position = smp_mod(position, longint'(1) << (size_log2 + 16));
    if (wrap == KrlSmpMirror) position = smp_mod(position, longint'(1) << (size_log2 + 17));
    sub = smp_floor_div(position, 256);
    texel = smp_floor_div(sub, 256);
    fraction = int'(smp_mod(sub, 256));
  endfunction

  // One quad of a sample
  class krl_smp_model_quad;
    int unsigned probe;
    int offset;  // c = 2k - (N - 1) half steps
    int unsigned level;
    int unsigned level_weight;
    longint center_x, center_y;  // 1/256 texels
    longint step_u, step_v;  // 2^-16 texels
    longint position_x, position_y;  // 2^-16 texels, after the wrap's reduction
    longint x0, y0;
    int unsigned fx, fy;
    longint tx[2], ty[2];
    bit border_x[2], border_y[2];

    function automatic int unsigned weight(int texel);
      int unsigned wx = texel[0] ? fx : 256 - fx;
      int unsigned wy = texel[1] ? fy : 256 - fy;
      return wx * wy;
    endfunction

    function automatic bit border(int texel);
      return border_x[texel[0]] || border_y[texel[1]];
    endfunction

    function automatic longint texel_x(int texel);
      return tx[texel[0]];
    endfunction

    function automatic longint texel_y(int texel);
      return ty[texel[1]];
    endfunction
  endclass

  // Probe count, levels and the quads of one sample
  class krl_smp_model_sample;
    krl_smp_slot_t slot;
    krl_smp_req_t req;
    krl_smp_status_e screen;
    int unsigned n;
    int lambda;  // probe level in 1/256
    int q, qi, qf, e;
    longint exp_entry;  // T[qf]
    krl_smp_model_quad quads[$];

    function new(krl_smp_slot_t slot, krl_smp_req_t req);
      this.slot = slot;
      this.req = req;
      screen = KrlSmpStOk;
      if (!slot.enable) screen = KrlSmpStSlot;
      else if (req.u[30:23] == 8'hff || req.v[30:23] == 8'hff) screen = KrlSmpStCoord;
      if (screen == KrlSmpStOk) plan();
    endfunction

    function automatic void add_quad(int unsigned k, int unsigned level, int unsigned weight);
      krl_smp_model_quad quad = new();
      int unsigned wl = smp_level_w(slot, level);
      int unsigned hl = smp_level_h(slot, level);

      quad.probe = k;
      quad.offset = 2 * int'(k) - ((1 << n) - 1);
      quad.level = level;
      quad.level_weight = weight;
      quad.center_x = smp_center(req.u, slot.wrap_u, wl);
      quad.center_y = smp_center(req.v, slot.wrap_v, hl);
      quad.step_u = smp_half_step(req.axis_u, exp_entry, e + int'(wl));
      quad.step_v = smp_half_step(req.axis_v, exp_entry, e + int'(hl));
      smp_position(quad.center_x, quad.step_u, quad.offset, slot.wrap_u, wl, quad.position_x,
                   quad.x0, quad.fx);
      smp_position(quad.center_y, quad.step_v, quad.offset, slot.wrap_v, hl, quad.position_y,
                   quad.y0, quad.fy);
      for (int i = 0; i < 2; i++) begin
        quad.tx[i] = smp_wrap_texel(quad.x0 + 64'(i), slot.wrap_u, wl, quad.border_x[i]);
        quad.ty[i] = smp_wrap_texel(quad.y0 + 64'(i), slot.wrap_v, hl, quad.border_y[i]);
      end
      quads.push_back(quad);
    endfunction

    function automatic void plan();
      int lod = int'(req.lod);
      int lod_minor = int'(req.lod_minor);
      int sizes = int'(slot.log2_width) + int'(slot.log2_height);
      int odd = sizes % 2;
      int unsigned l0;
      int unsigned f;

      // Probe count
      n = 0;
      if (lod > lod_minor) begin
        n = int'(smp_floor_div(longint'(lod) - longint'(lod_minor) + 255, 256));
        if (n > 32'(slot.aniso_log2)) n = 32'(slot.aniso_log2);
      end

      // Probe level
      lambda = lod_minor;
      if (lod - 256 * int'(n) > lambda) lambda = lod - 256 * int'(n);
      if (lambda < 0) lambda = 0;
      if (lambda > 256 * (int'(slot.levels) - 1)) lambda = 256 * (int'(slot.levels) - 1);

      // Step exponent and exp_entry entry
      q = lod - 256 * int'(n) + 128 * odd;
      qi = int'(smp_floor_div(64'(q), 256));
      qf = int'(smp_mod(64'(q), 256));
      e = qi - (sizes + odd) / 2 - 15;
      exp_entry = smp_exp_table(qf);

      // Quads, probe by probe, the lower level first
      l0 = lambda / 256;
      f = lambda % 256;
      for (int unsigned k = 0; k < (1 << n); k++) begin
        if (!slot.mip_linear) add_quad(k, (lambda + 128) / 256, 256);
        else if (f == 0) add_quad(k, l0, 256);
        else begin
          add_quad(k, l0, 256 - f);
          add_quad(k, l0 + 1, f);
        end
      end
    endfunction

    // Line of a texel of a quad, or -1 for a border texel
    function automatic longint texel_line(krl_smp_model_quad quad, int texel);
      if (quad.border(texel)) return -1;
      return longint'(smp_texel_address(
          slot, quad.level, quad.texel_x(texel), quad.texel_y(texel)
      ) / 64);
    endfunction

    function automatic void quad_lines(krl_smp_model_quad quad, ref longint unsigned lines[$]);
      longint line;
      lines.delete();
      for (int texel = 0; texel < QuadTexels; texel++) begin
        line = texel_line(quad, texel);
        if (line >= 0 && !(longint'(line) inside {lines})) lines.push_back(line);
      end
    endfunction

    // Channel codes of a texel and the scale of each channel
    function automatic void texel_codes(krl_memory mem, krl_smp_model_quad quad, int texel,
                                        output longint codes[NumChannels]);
      longint unsigned address;
      longint bytes[4];

      foreach (codes[c]) codes[c] = 0;
      if (quad.border(texel)) return;
      address = smp_texel_address(slot, quad.level, quad.texel_x(texel), quad.texel_y(texel));
      for (int b = 0; b < 4; b++)
      bytes[b] = b < smp_texel_bytes(slot.format) ?
          longint'(mem.read_byte(AddrW'(address + 64'(b)))) : 0;
      case (slot.format)
        KrlSmpR8: codes = '{bytes[0], 0, 0, 255};
        KrlSmpRg8: codes = '{bytes[0], bytes[1], 0, 255};
        KrlSmpRgba8: codes = '{bytes[0], bytes[1], bytes[2], bytes[3]};
        default:
        codes = '{
            smp_srgb_table(32'(bytes[0])),
            smp_srgb_table(32'(bytes[1])),
            smp_srgb_table(32'(bytes[2])),
            bytes[3]
        };
      endcase
    endfunction

    function automatic longint unsigned scale(int channel);
      return slot.format == KrlSmpSrgba8 && channel < 3 ? 65536 : 255;
    endfunction

    // Exact sum A of one channel
    function automatic longint sum(krl_memory mem, int channel);
      longint total = 0;
      longint codes[NumChannels];
      foreach (quads[i]) begin
        longint bilinear = 0;
        for (int texel = 0; texel < QuadTexels; texel++) begin
          texel_codes(mem, quads[i], texel, codes);
          bilinear += longint'(quads[i].weight(texel)) * codes[channel];
        end
        total += longint'(quads[i].level_weight) * bilinear;
      end
      return total;
    endfunction
  endclass

  // a / (scale * 2^shift) rounded to the nearest FP32, ties to even
  function automatic fp32_t smp_round_fp32(longint unsigned a, longint unsigned scale, int shift);
    longint unsigned numerator = a;
    longint unsigned divisor = scale;
    longint unsigned quotient;
    longint unsigned remainder;
    int exponent = 0;  // value = numerator / divisor * 2^(exponent - shift)
    int biased;

    if (a == 0) return '0;
    while (numerator >= (divisor << 24)) begin
      divisor = divisor << 1;
      exponent++;
    end
    while (numerator < (divisor << 23)) begin
      numerator = numerator << 1;
      exponent--;
    end
    quotient  = numerator / divisor;
    remainder = numerator % divisor;
    if (2 * remainder > divisor || (2 * remainder == divisor && quotient[0])) quotient++;
    if (quotient == (longint'(1) << 24)) begin
      quotient = quotient >> 1;
      exponent++;
    end
    biased = 127 + 23 + exponent - shift;
    if (biased <= 0 || biased >= 255) begin
      $error("smp_round_fp32: %0d / (%0d * 2^%0d) is outside the normal range", a, scale, shift);
      return '0;
    end
    return {1'b0, 8'(biased), quotient[22:0]};
  endfunction

  function automatic int unsigned smp_quads(krl_smp_slot_t slot, krl_smp_req_t req);
    krl_smp_model_sample sample = new(slot, req);
    return sample.screen == KrlSmpStOk ? sample.quads.size() : 1;
  endfunction

  // Distinct lines of the whole sample, in order of first use; the queue is cleared first
  function automatic void smp_lines(krl_smp_slot_t slot, krl_smp_req_t req,
                                    ref longint unsigned lines[$]);
    krl_smp_model_sample sample = new(slot, req);
    longint unsigned quad_lines[$];
    lines.delete();
    foreach (sample.quads[i]) begin
      sample.quad_lines(sample.quads[i], quad_lines);
      foreach (quad_lines[j]) if (!(quad_lines[j] inside {lines})) lines.push_back(quad_lines[j]);
    end
  endfunction

  // One lookup per distinct line of each quad
  function automatic int unsigned smp_lookups(krl_smp_slot_t slot, krl_smp_req_t req);
    krl_smp_model_sample sample = new(slot, req);
    longint unsigned quad_lines[$];
    int unsigned count = 0;
    foreach (sample.quads[i]) begin
      sample.quad_lines(sample.quads[i], quad_lines);
      count += quad_lines.size();
    end
    return count;
  endfunction

  // Error response on either beat of a line
  function automatic bit smp_line_error(krl_memory mem, longint unsigned line);
    return mem.response(AddrW'(64 * line)) [1] || mem.response(AddrW'(64 * line + 32)) [1];
  endfunction

  function automatic krl_smp_rsp_t smp_expect(krl_smp_slot_t slot, krl_smp_req_t req,
                                              krl_memory mem);
    krl_smp_model_sample sample = new(slot, req);
    krl_smp_rsp_t rsp;
    longint unsigned lines[$];

    rsp.id = req.id;
    rsp.status = sample.screen;
    rsp.color = '0;
    if (sample.screen != KrlSmpStOk) return rsp;

    smp_lines(slot, req, lines);
    foreach (lines[i])
    if (smp_line_error(mem, lines[i])) begin
      rsp.status = KrlSmpStFetch;
      return rsp;
    end

    for (int channel = 0; channel < NumChannels; channel++)
    rsp.color[channel] =
        smp_round_fp32(sample.sum(mem, channel), sample.scale(channel), 24 + sample.n);
    return rsp;
  endfunction

  // Intermediate quantities of a sample, for failure messages
  function automatic string smp_describe(krl_smp_slot_t slot, krl_smp_req_t req,
                                         krl_memory mem = null);
    krl_smp_model_sample sample = new(slot, req);
    string text;
    longint codes[NumChannels];

    text = $sformatf(
        {
          "slot en %0d base_line 0x%0h lw %0d lh %0d levels %0d format %0d wrap %0d %0d ",
          "aniso %0d linear %0d; req id %0d u 0x%h v 0x%h lod %0d minor %0d axis %0d %0d"
        },
        slot.enable,
        slot.base_line,
        slot.log2_width,
        slot.log2_height,
        slot.levels,
        slot.format,
        slot.wrap_u,
        slot.wrap_v,
        slot.aniso_log2,
        slot.mip_linear,
        req.id,
        req.u,
        req.v,
        req.lod,
        req.lod_minor,
        req.axis_u,
        req.axis_v
    );
    if (sample.screen != KrlSmpStOk)
      return {text, $sformatf("\n  screened, status %0d", sample.screen)};

    text = {
      text,
      $sformatf(
          "\n  n %0d lambda_p %0d q %0d qi %0d qf %0d E %0d T %0d",
          sample.n,
          sample.lambda,
          sample.q,
          sample.qi,
          sample.qf,
          sample.e,
          sample.exp_entry
      )
    };
    foreach (sample.quads[i]) begin
      krl_smp_model_quad quad = sample.quads[i];
      text = {
        text,
        $sformatf(
            {
              "\n  quad %0d: probe %0d c %0d level %0d weight %0d X %0d Y %0d step %0d %0d ",
              "P %0d %0d x0 %0d y0 %0d fx %0d fy %0d"
            },
            i,
            quad.probe,
            quad.offset,
            quad.level,
            quad.level_weight,
            quad.center_x,
            quad.center_y,
            quad.step_u,
            quad.step_v,
            quad.position_x,
            quad.position_y,
            quad.x0,
            quad.y0,
            quad.fx,
            quad.fy
        )
      };
      for (int texel = 0; texel < QuadTexels; texel++) begin
        if (quad.border(texel)) begin
          text = {text, $sformatf("\n    texel %0d border weight %0d", texel, quad.weight(texel))};
          continue;
        end
        text = {
          text,
          $sformatf(
              "\n    texel %0d (%0d, %0d) weight %0d line 0x%0h",
              texel,
              quad.texel_x(
                  texel
              ),
              quad.texel_y(
                  texel
              ),
              quad.weight(
                  texel
              ),
              sample.texel_line(
                  quad, texel
              )
          )
        };
        if (mem != null) begin
          sample.texel_codes(mem, quad, texel, codes);
          text = {
            text, $sformatf(" codes %0d %0d %0d %0d", codes[0], codes[1], codes[2], codes[3])
          };
        end
      end
    end
    return text;
  endfunction

endpackage
