// Self-test of the sampler's reference model on hand-worked samples
module krl_smp_model_test;
  import krl_pkg::*;
  import krl_smp_pkg::*;
  import krl_tb_pkg::*;
  import krl_smp_model_pkg::*;

  localparam fp32_t F0 = 32'h0000_0000;
  localparam fp32_t F01 = 32'h3dcc_cccd;
  localparam fp32_t F015 = 32'h3e19_999a;
  localparam fp32_t F02 = 32'h3e4c_cccd;
  localparam fp32_t F04 = 32'h3ecc_cccd;
  localparam fp32_t F05 = 32'h3f00_0000;
  localparam fp32_t F06 = 32'h3f19_999a;
  localparam fp32_t F075 = 32'h3f40_0000;
  localparam fp32_t F08 = 32'h3f4c_cccd;
  localparam fp32_t F1 = 32'h3f80_0000;

  localparam fp32_t UHalf = 32'h3f00_0000;
  localparam fp32_t UQuarter = 32'h3e80_0000;
  localparam fp32_t UThreeEighths = 32'h3ec0_0000;

  int errors = 0;
  int checks = 0;
  krl_memory mem;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR: %s", what);
    end
  endfunction

  function automatic void check_value(longint seen, longint expected, string what);
    check(seen == expected, $sformatf("%s: %0d, expected %0d", what, seen, expected));
  endfunction

  function automatic krl_smp_slot_t make_slot(
      int lw, int lh, int levels, krl_smp_format_e format, krl_smp_wrap_e wrap_u,
      krl_smp_wrap_e wrap_v, int aniso = 0, bit linear = 1'b1, longint base_line = 64'h40);
    krl_smp_slot_t slot;
    slot.enable = 1'b1;
    slot.base_line = LineAddrW'(base_line);
    slot.log2_width = LogSizeW'(lw);
    slot.log2_height = LogSizeW'(lh);
    slot.levels = MipLevelW'(levels);
    slot.format = format;
    slot.wrap_u = wrap_u;
    slot.wrap_v = wrap_v;
    slot.aniso_log2 = AnisoW'(aniso);
    slot.mip_linear = linear;
    return smp_limit_slot(slot);
  endfunction

  function automatic krl_smp_req_t make_req(fp32_t u, fp32_t v, int lod = 0, int lod_minor = 0,
                                            int axis_u = 16384, int axis_v = 0);
    krl_smp_req_t req;
    req.id = 8'h5a;
    req.slot = '0;
    req.u = u;
    req.v = v;
    req.lod = SmpLodW'(lod);
    req.lod_minor = SmpLodW'(lod_minor);
    req.axis_u = SmpAxisW'(axis_u);
    req.axis_v = SmpAxisW'(axis_v);
    return req;
  endfunction

  function automatic void put(krl_smp_slot_t slot, int level, int x, int y, logic [31:0] texel);
    longint unsigned address = smp_texel_address(slot, level, 64'(x), 64'(y));
    for (int b = 0; b < smp_texel_bytes(slot.format); b++)
    mem.write_byte(AddrW'(address + 64'(b)), texel[8*b+:8]);
  endfunction

  function automatic void expect_color(string label, krl_smp_slot_t slot, krl_smp_req_t req,
                                       krl_smp_status_e status, fp32_t r, fp32_t g, fp32_t b,
                                       fp32_t a);
    krl_smp_rsp_t rsp = smp_expect(slot, req, mem);
    fp32_t expected[NumChannels] = '{r, g, b, a};
    bit good = rsp.id == req.id && rsp.status == status;
    foreach (expected[c]) good &= rsp.color[c] == expected[c];
    check(good, $sformatf(
          "%s: id %h status %0d color %h %h %h %h, expected status %0d color %h %h %h %h\n%s",
          label,
          rsp.id,
          rsp.status,
          rsp.color[0],
          rsp.color[1],
          rsp.color[2],
          rsp.color[3],
          status,
          r,
          g,
          b,
          a,
          smp_describe(
              slot, req, mem
          )
          ));
  endfunction

  // Texel columns of the first quad
  function automatic void expect_columns(string label, krl_smp_slot_t slot, krl_smp_req_t req,
                                         longint x0, int fx, longint xa, longint xb, bit border_a,
                                         bit border_b);
    krl_smp_model_sample sample = new(slot, req);
    krl_smp_model_quad   quad = sample.quads[0];
    check(
        quad.x0 == x0 && quad.fx == fx && quad.tx[0] == xa && quad.tx[1] == xb &&
            quad.border_x[0] == border_a && quad.border_x[1] == border_b,
        $sformatf(
        "%s: x0 %0d fx %0d texels %0d %0d border %0d %0d, expected %0d %0d %0d %0d %0d %0d",
        label,
        quad.x0,
        quad.fx,
        quad.tx[0],
        quad.tx[1],
        quad.border_x[0],
        quad.border_x[1],
        x0,
        fx,
        xa,
        xb,
        border_a,
        border_b
        ));
  endfunction

  // Tables and rounding
  task automatic test_tables();
    real entry;
    check_value(smp_exp_table(0), 65536, "T[0]");
    check_value(smp_exp_table(128), 92682, "T[128]");  // 65536 * sqrt(2) = 92681.9
    check_value(smp_srgb_table(0), 0, "E[0]");
    check_value(smp_srgb_table(255), 65536, "E[255]");
    check_value(smp_srgb_table(128), 14147, "E[128]");  // ((128/255 + 0.055) / 1.055)^2.4 = 0.21587

    // No entry within 1e-6 of a tie, so the double's rounding of the formula is safe
    for (int j = 0; j < 256; j++) begin
      real x = real'(j) / 255.0;
      entry = 65536.0 * $pow(2.0, real'(j) / 256.0);
      check(magnitude(entry - $floor(entry) - 0.5) > 1e-6, $sformatf("T[%0d] near a tie", j));
      entry = 65536.0 * (x <= 0.04045 ? x / 12.92 : $pow((x + 0.055) / 1.055, 2.4));
      check(magnitude(entry - $floor(entry) - 0.5) > 1e-6, $sformatf("E[%0d] near a tie", j));
    end

    // Ties to even: (2^24 + 1) / 2^25 lies halfway between 0.5 and its successor
    check_value(smp_round_fp32((longint'(1) << 24) + 1 << 15, 65536, 24), 32'h3f00_0000,
                "tie to even, down");
    check_value(smp_round_fp32((longint'(1) << 24) + 3 << 15, 65536, 24), 32'h3f00_0002,
                "tie to even, up");
    check_value(smp_round_fp32(longint'(1) << 40, 65536, 24), F1, "2^40 / 2^40");
    check_value(smp_round_fp32(255 * (longint'(1) << 28), 255, 28), F1, "one at scale 255");
    check_value(smp_round_fp32(1, 65536, 28), 32'h2980_0000, "2^-44, the smallest value");
  endtask

  // Every result within half an ulp, and even on a tie, checked in 128-bit integers
  task automatic test_rounding_random();
    for (int i = 0; i < 20000; i++) begin
      longint unsigned a = {$urandom, $urandom} >> (19 + $urandom_range(44));
      longint unsigned scale = $urandom_range(1) != 0 ? 255 : 65536;
      int shift = 24 + $urandom_range(4);
      fp32_t bits;
      logic [127:0] lhs, rhs, diff, bound;
      int t;
      if (a == 0) a = 1;
      bits = smp_round_fp32(a, scale, shift);
      t = shift + int'(bits[30:23]) - 150;  // value = M * 2^(t - shift)
      if (t >= 0) begin
        lhs   = 128'(a);
        rhs   = (128'({1'b1, bits[22:0]}) * 128'(scale)) << t;
        bound = 128'(scale) << t;
      end else begin
        lhs   = 128'(a) << (-t);
        rhs   = 128'({1'b1, bits[22:0]}) * 128'(scale);
        bound = 128'(scale);
      end
      diff = lhs > rhs ? lhs - rhs : rhs - lhs;
      // Below a power of two the lower neighbour is only half an ulp away
      check(
          bits[22:0] == 0 && lhs < rhs ? 4 * diff <= bound :
              2 * diff < bound || (2 * diff == bound && !bits[0]),
          $sformatf("rounding of %0d / (%0d * 2^%0d) gave %h", a, scale, shift, bits));
    end
  endtask

  // Slot limits
  task automatic test_limits();
    krl_smp_slot_t raw = '0;
    krl_smp_slot_t slot;
    raw.log2_width = 4'd15;
    raw.log2_height = 4'd3;
    raw.levels = 4'd0;
    raw.aniso_log2 = 3'd7;
    slot = smp_limit_slot(raw);
    check(
        slot.log2_width == 12 && slot.log2_height == 3 && slot.levels == 1 && slot.aniso_log2 == 4,
        "limits of sizes, zero levels and anisotropy");

    raw.log2_width = 4'd3;
    raw.log2_height = 4'd1;
    raw.levels = 4'd15;
    slot = smp_limit_slot(raw);
    check_value(slot.levels, 4, "levels of an 8x2 texture");  // max(3, 1) + 1

    raw.base_line = '1;
    slot = smp_limit_slot(raw, 40);
    check_value(slot.base_line, (longint'(1) << 34) - 1, "base above addr_w 40");
  endtask

  // Memory layout
  task automatic test_layout();
    krl_smp_slot_t slot = make_slot(
        2, 1, 2, KrlSmpRg8, KrlSmpRepeat, KrlSmpRepeat, 0, 1'b1, 64'h1000 / 64
    );
    longint unsigned first;
    longint unsigned last;

    // 4x2 RG8 at 0x1000: (3, 1) at 0x1000 + 2 * (8 + 3), level 1 at the next line
    check_value(smp_texel_address(slot, 0, 3, 1), 64'h1016, "4x2 RG8 texel (3, 1)");
    check_value(64 * smp_level_start(slot, 1), 64'h1040, "4x2 RG8 level 1");
    check_value(smp_texel_address(slot, 1, 1, 0), 64'h1042, "4x2 RG8 level 1 texel (1, 0)");
    check_value(smp_texture_bytes(slot), 128, "4x2 RG8 bytes");

    // 16x8 RGBA8 in 4x4 tiles: 8 + 2 + 1 + 1 + 1 lines; (5, 6) in tile (1, 1), place 2 * 4 + 1
    slot = make_slot(4, 3, 5, KrlSmpRgba8, KrlSmpRepeat, KrlSmpRepeat, 0, 1'b1, 0);
    check_value(smp_texture_bytes(slot), 13 * 64, "16x8 RGBA8 bytes");
    check_value(smp_texel_address(slot, 0, 5, 6), 64 * 5 + 4 * 9, "16x8 RGBA8 texel (5, 6)");
    check_value(smp_level_start(slot, 2), 10, "16x8 RGBA8 level 2");
    check_value(smp_level_start(slot, 4), 12, "16x8 RGBA8 level 4");

    // 8x8 R8 tiles; a 2x2 level fills one tile in its texel layout
    slot = make_slot(4, 4, 5, KrlSmpR8, KrlSmpRepeat, KrlSmpRepeat, 0, 1'b1, 0);
    check_value(smp_texture_bytes(slot), (4 + 1 + 1 + 1 + 1) * 64, "16x16 R8 bytes");
    check_value(smp_texel_address(slot, 3, 1, 1), 64 * 6 + 9, "16x16 R8 level 3 texel (1, 1)");

    // 4096x4096 RGBA8, 13 levels: sum of 4^(10 - l) for l <= 10, then 1 + 1
    slot = make_slot(12, 12, 13, KrlSmpRgba8, KrlSmpRepeat, KrlSmpRepeat, 0, 1'b1, 0);
    check_value(smp_texture_bytes(slot), 64 * (1398101 + 2), "4096x4096 RGBA8 bytes");

    // Random fill covers every line of the texture and nothing past it
    mem  = new();
    slot = make_slot(3, 3, 4, KrlSmpRgba8, KrlSmpRepeat, KrlSmpRepeat, 0, 1'b1, 64'h100);
    smp_write_texture(mem, slot);
    first = 64 * 64'h100;
    last  = first + smp_texture_bytes(slot) - 1;  // 4 + 1 + 1 + 1 lines
    check(mem.written(AddrW'(first)) && mem.written(AddrW'(last)) && !mem.written(AddrW'(last + 1)
          ) && !mem.written(AddrW'(first - 1)), "random texture covers exactly its lines");
  endtask

  // u = 2^41 on a 4096-wide repeat texture
  task automatic test_huge_repeat();
    krl_smp_slot_t slot = make_slot(12, 0, 1, KrlSmpR8, KrlSmpRepeat, KrlSmpRepeat);
    krl_smp_req_t req = make_req(32'h5400_0000, UHalf);
    longint unsigned lines[$];

    mem = new();
    put(slot, 0, 4095, 0, 200);
    put(slot, 0, 0, 0, 100);

    // X = -128, P = -32768 reduced modulo 2^28: x0 = 4095, fx = 128, then 4096 wraps to 0
    expect_columns("u = 2^41 repeat", slot, req, 4095, 128, 4095, 0, 0, 0);

    // (200 + 100) / 2 / 255 = 10/17 = 1.0010110 10010110 10010110 | 1... * 2^-1, rounded up
    expect_color("u = 2^41 repeat", slot, req, KrlSmpStOk, 32'h3f16_9697, F0, F0, F1);

    // Tiles of 8x1 used texels: texel 4095 in line 511, texel 0 in line 0
    smp_lines(slot, req, lines);
    check(lines.size() == 2 && lines[0] == 64'h40 + 511 && lines[1] == 64'h40, $sformatf(
          "u = 2^41 lines %p", lines));
    check_value(smp_lookups(slot, req), 2, "u = 2^41 lookups");
    check_value(smp_quads(slot, req), 1, "u = 2^41 quads");

    // An error on the second beat of either line fails the sample
    mem.set_response(AddrW'(64 * (64'h40 + 511) + 32), AxiRespSlverr);
    expect_color("u = 2^41 SLVERR", slot, req, KrlSmpStFetch, F0, F0, F0, F0);
    mem.set_response(AddrW'(64 * (64'h40 + 511) + 32), RespExokay);
    expect_color("u = 2^41 EXOKAY", slot, req, KrlSmpStOk, 32'h3f16_9697, F0, F0, F1);
    mem.set_response(AddrW'(64 * 64'h40), AxiRespDecerr);
    expect_color("u = 2^41 DECERR", slot, req, KrlSmpStFetch, F0, F0, F0, F0);
  endtask

  // 1x1 textures
  task automatic test_one_texel();
    krl_smp_slot_t slot = make_slot(0, 0, 1, KrlSmpRgba8, KrlSmpRepeat, KrlSmpMirror);
    krl_smp_req_t req = make_req(32'h3e99_999a, 32'h3f33_3333, 2000, 1000, 9000, -7000);
    longint unsigned lines[$];

    mem = new();
    put(slot, 0, 0, 0, 32'h8033_00ff);

    // 16 probes, all on texel (0, 0): 255/255, 0, 51/255, 128/255 = 2^-1 * 1.00000001 00000001 ...
    slot.aniso_log2 = 4;
    expect_color("1x1 repeat", slot, req, KrlSmpStOk, F1, F0, F02, 32'h3f00_8081);
    check_value(smp_quads(slot, req), 16, "1x1 quads");
    check_value(smp_lookups(slot, req), 16, "1x1 lookups");
    smp_lines(slot, req, lines);
    check(lines.size() == 1 && lines[0] == 64'h40, $sformatf("1x1 lines %p", lines));

    // Border: u = 1/4 gives X = 64 - 128, so x0 = -1 (border) and texel 0 with fx = 192.
    // 0.75 of each channel: 0.75, 0, 0.15, 96/255 = 2^-2 * 1.10000001 10000001 1... rounded up.
    slot = make_slot(0, 0, 1, KrlSmpRgba8, KrlSmpBorder, KrlSmpBorder);
    req  = make_req(UQuarter, UHalf);
    expect_columns("1x1 border", slot, req, -1, 192, -1, 0, 1, 0);
    expect_color("1x1 border", slot, req, KrlSmpStOk, F075, F0, F015, 32'h3ec0_c0c1);

    // sRGB code 255 is E = 65536, exactly 1.0; code 128 is 14147 / 65536, exact in FP32
    slot = make_slot(0, 0, 1, KrlSmpSrgba8, KrlSmpRepeat, KrlSmpRepeat);
    req  = make_req(UHalf, UHalf);
    put(slot, 0, 0, 0, 32'hff_ffffff);
    expect_color("sRGB 255", slot, req, KrlSmpStOk, F1, F1, F1, F1);
    put(slot, 0, 0, 0, 32'h8080_0080);
    expect_color("sRGB 128", slot, req, KrlSmpStOk, 32'h3e5d_0c00, F0, 32'h3e5d_0c00,
                 32'h3f00_8081);
  endtask

  // Wrap modes at both edges of a 4x4 RG8 texture with R = 51 (x + 1) and G = 51 (y + 1).
  // u = 0 gives x = -1/2 (x0 = -1, fx = 128) and u = 1 gives x = 7/2; the other coordinate
  // is 3/8, on texel 1 with no fraction, so 0.4.
  task automatic test_wrap_edges();
    krl_smp_wrap_e modes[4] = '{KrlSmpRepeat, KrlSmpMirror, KrlSmpEdge, KrlSmpBorder};
    fp32_t edges[2] = '{32'h0000_0000, 32'h3f80_0000};

    // Low and high edge values by mode: repeat blends 204 and 51, mirror and clamp to edge
    // repeat the edge texel, border halves it.
    fp32_t value[4][2] = '{'{F05, F05}, '{F02, F08}, '{F02, F08}, '{F01, F04}};
    fp32_t other[4] = '{F04, F04, F04, F02};
    fp32_t alpha[4] = '{F1, F1, F1, F05};
    longint x0[4][2] = '{'{3, 3}, '{7, 3}, '{-1, 3}, '{-1, 3}};
    longint xa[4][2] = '{'{3, 3}, '{0, 3}, '{0, 3}, '{-1, 3}};
    longint xb[4][2] = '{'{0, 0}, '{0, 3}, '{0, 3}, '{0, -1}};
    bit ba[4][2] = '{'{0, 0}, '{0, 0}, '{0, 0}, '{1, 0}};
    bit bb[4][2] = '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 1}};

    for (int m = 0; m < 4; m++) begin
      krl_smp_slot_t slot = make_slot(2, 2, 1, KrlSmpRg8, modes[m], modes[m]);
      mem = new();
      for (int y = 0; y < 4; y++)
      for (int x = 0; x < 4; x++) put(slot, 0, x, y, 32'(51 * (x + 1) + 256 * 51 * (y + 1)));
      for (int e = 0; e < 2; e++) begin
        string label = $sformatf("%s edge %0d", modes[m].name(), e);
        expect_columns({label, " u"}, slot, make_req(edges[e], UThreeEighths), x0[m][e], 128,
                       xa[m][e], xb[m][e], ba[m][e], bb[m][e]);
        expect_color({label, " u"}, slot, make_req(edges[e], UThreeEighths), KrlSmpStOk,
                     value[m][e], other[m], F0, alpha[m]);
        expect_color({label, " v"}, slot, make_req(UThreeEighths, edges[e]), KrlSmpStOk, other[m],
                     value[m][e], F0, alpha[m]);
      end
    end

    // Repeat just below 0: u' = 1 - 2^-24, X = 1023 - 128, so x0 = 3 and fx = 127.
    // (129 * 204 + 127 * 51) / (256 * 255) = 32793/65280 = 2^-1 * (1 + 3/640), and
    // 3/640 = 0.0000000 1001 1001 ... rounds up in the last place.
    begin
      krl_smp_slot_t slot = make_slot(2, 2, 1, KrlSmpRg8, KrlSmpRepeat, KrlSmpRepeat);
      krl_smp_req_t  req = make_req(32'hb380_0000, UThreeEighths);
      expect_columns("repeat u = -2^-24", slot, req, 3, 127, 3, 0, 0, 0);
      expect_color("repeat u = -2^-24", slot, req, KrlSmpStOk, 32'h3f00_999a, F04, F0, F1);
    end
  endtask

  // A 16-probe footprint clamped to a one-level 4096x1 texture: lod 20.5, lod_minor 16.5
  task automatic test_clamped_footprint();
    krl_smp_slot_t slot = make_slot(12, 0, 1, KrlSmpR8, KrlSmpRepeat, KrlSmpRepeat, 4);
    krl_smp_req_t req = make_req(UQuarter, UHalf, 5248, 4224, 16384, 0);
    krl_smp_model_sample sample = new(slot, req);
    longint unsigned lines[$];

    mem = new();
    for (int x = 0; x < 4096; x++) put(slot, 0, x, 0, 32'(x >> 4));

    // n = min(4, ceil(1024 / 256)) = 4 and the level clamps to 0. S = 12, so q = 4224,
    // qi = 16, qf = 128 and E = 16 - 6 - 15 = -5. step_u = 16384 * 92682 * 2^7 = 2^21 * 92682.
    check_value(sample.n, 4, "clamped footprint n");
    check_value(sample.lambda, 0, "clamped footprint level");
    check_value(sample.quads.size(), 16, "clamped footprint quads");
    check_value(sample.e, -5, "clamped footprint E");
    check_value(sample.quads[0].step_u, longint'(92682) << 21, "clamped footprint step");
    check_value(sample.quads[0].step_v, 0, "clamped footprint step v");

    // x = 1023.5 + 32 * 92682 * c texels, and 32 * 92682 = 320 mod 4096, so
    // x0 = 1023 + 320 c mod 4096 with fx = 128: 319 for c = -15, 1727 for c = 15
    check_value(sample.quads[0].x0, 319, "probe 0 x0");
    check_value(sample.quads[0].fx, 128, "probe 0 fx");
    check_value(sample.quads[15].x0, 1727, "probe 15 x0");
    check_value(sample.quads[7].x0, 703, "probe 7 x0");
    check_value(sample.quads[8].x0, 1343, "probe 8 x0");

    // Texel value x >> 4: pair sums 39 119 199 279 359 439 7 87 167 247 327 407 487 55 135 215
    // add to 3568, so the value is 3568 / 32 / 255 = 223/510 = 2^-2 * 1.1011111 11011111 ...
    expect_color("clamped footprint", slot, req, KrlSmpStOk, 32'h3edf_dfe0, F0, F0, F1);

    // Centred at u = 1/2 the probes pair off as x and 4095 - x, whose values add to 255
    expect_color("clamped footprint, centre 1/2", slot, make_req(UHalf, UHalf, 5248, 4224, 16384, 0
                 ), KrlSmpStOk, F05, F0, F0, F1);

    // x0 = 7 mod 8 for every probe, so each quad straddles two tiles, all 32 different
    smp_lines(slot, req, lines);
    check_value(lines.size(), 32, "clamped footprint lines");
    check_value(smp_lookups(slot, req), 32, "clamped footprint lookups");

    // At the top of s5.8: q = 8191 - 1024, qi = 27, qf = 255, E = 6, E + wl = 18. Clamp to
    // edge sends probes 0 to 7 to texel 0 and probes 8 to 15 to texel 4095: (0 + 255) / 2 / 255.
    slot.wrap_u = KrlSmpEdge;
    req = make_req(UQuarter, UHalf, 8191, 7167, 16384, 0);
    sample = new(slot, req);
    check_value(sample.quads[0].step_u, longint'(130718) << 32, "top lod step");
    check_value(sample.quads[0].tx[0], 0, "top lod probe 0");
    check_value(sample.quads[15].tx[1], 4095, "top lod probe 15");
    expect_color("top lod clamp to edge", slot, req, KrlSmpStOk, F05, F0, F0, F1);

    // 1x4096 mirrored along v: the step 2^32 * 130718 is a multiple of the period 2^29, so
    // every probe sits at y = 1023.5, texels 63 and 64: 63.5 / 255 = 127/510.
    slot = make_slot(0, 12, 1, KrlSmpR8, KrlSmpMirror, KrlSmpMirror, 4);
    mem  = new();
    for (int y = 0; y < 4096; y++) put(slot, 0, 0, y, 32'(y >> 4));
    req = make_req(UHalf, UQuarter, 8191, 7167, 0, 16384);
    expect_color("top lod mirrored 1x4096", slot, req, KrlSmpStOk, 32'h3e7e_feff, F0, F0, F1);

    // Clamp to border on the same: every probe leaves the texture, nothing is read
    slot.wrap_v = KrlSmpBorder;
    expect_color("top lod border 1x4096", slot, req, KrlSmpStOk, F0, F0, F0, F0);
    check_value(smp_lookups(slot, req), 0, "top lod border lookups");
  endtask

  // Probe count, level choice and steps
  task automatic test_probe_plan();
    krl_smp_slot_t slot = make_slot(6, 6, 7, KrlSmpRgba8, KrlSmpRepeat, KrlSmpRepeat, 1);
    krl_smp_req_t req = make_req(UHalf, UHalf, 1280, 512, 16384, 0);
    krl_smp_model_sample sample = new(slot, req);

    // Anisotropy 2 caps n = ceil(768 / 256) = 3 at 1. lambda = max(512, 1024) = 1024, level 4.
    // E = 4 - 6 - 15 = -17, so at level 4 (wl = 2) step_u = 2^30 * 2^-15 = half a texel.
    // The centre x = 1.5 (X = 384), so the probes are at 1.0 and 2.0.
    check_value(sample.n, 1, "anisotropy cap n");
    check_value(sample.lambda, 1024, "anisotropy cap level");
    check_value(sample.quads.size(), 2, "anisotropy cap quads");
    check_value(sample.quads[0].step_u, 32768, "anisotropy cap step");
    check_value(sample.quads[0].x0, 1, "anisotropy cap probe 0");
    check_value(sample.quads[0].fx, 0, "anisotropy cap probe 0 fraction");
    check_value(sample.quads[1].x0, 2, "anisotropy cap probe 1");

    // lod below lod_minor: n = 0 and lambda = lod_minor = 600, so 168 at level 2, 88 at 3
    sample = new(slot, make_req(UHalf, UHalf, 256, 600));
    check(
        sample.n == 0 && sample.quads.size() == 2 && sample.quads[0].level == 2 &&
            sample.quads[0].level_weight == 168 && sample.quads[1].level == 3 &&
            sample.quads[1].level_weight == 88,
        "lod below lod_minor");

    // One step of 1/256 above lod_minor already takes two probes
    sample = new(slot, make_req(UHalf, UHalf, 513, 512));
    check(sample.n == 1 && sample.lambda == 512 && sample.quads.size() == 2,
          "lod one code above lod_minor");

    // Nearest: 600 + 128 rounds to level 2, 640 + 128 to level 3
    slot.mip_linear = 1'b0;
    sample = new(slot, make_req(UHalf, UHalf, 600, 600));
    check(sample.quads.size() == 1 && sample.quads[0].level == 2, "nearest 600");
    sample = new(slot, make_req(UHalf, UHalf, 640, 640));
    check(sample.quads.size() == 1 && sample.quads[0].level == 3, "nearest 640");

    // Level clamps: 3000 to the last level 6, -1000 to level 0
    slot.mip_linear = 1'b1;
    sample = new(slot, make_req(UHalf, UHalf, 3000, 3000));
    check(sample.lambda == 1536 && sample.quads.size() == 1 && sample.quads[0].level == 6,
          "level clamp at the top");
    sample = new(slot, make_req(UHalf, UHalf, -1000, -1000));
    check(sample.lambda == 0 && sample.quads.size() == 1 && sample.quads[0].level == 0,
          "level clamp at the bottom");

    // 16 trilinear probes issue 32 quads
    slot.aniso_log2 = 4;
    check_value(smp_quads(slot, make_req(UHalf, UHalf, 1600, 300)), 32, "16 trilinear probes");

    // Steps round toward zero: 1x1, lod -2, E = -2 - 15 = -17, so 3 * 65536 * 2^-17 = 1.5
    slot   = make_slot(0, 0, 1, KrlSmpR8, KrlSmpRepeat, KrlSmpRepeat, 1);
    sample = new(slot, make_req(UHalf, UHalf, -512, -512, -3, 3));
    check(sample.quads[0].step_u == -1 && sample.quads[0].step_v == 1, $sformatf(
          "step rounding toward zero: %0d %0d", sample.quads[0].step_u, sample.quads[0].step_v));

    // q of -100 - 256 is -356: qi = -2, qf = 156
    sample = new(slot, make_req(UHalf, UHalf, -100, -1000, 1, 1));
    check(sample.qi == -2 && sample.qf == 156, "negative q split");

    // 2x1, odd S: q = 128, qi = 0, qf = 128, E = 0 - 1 - 15 = -16, so at level 0 (wl = 1)
    // step_u = 2^14 * 92682 * 2^-15 = 46341, half of sqrt(2) texels
    slot   = make_slot(1, 0, 1, KrlSmpR8, KrlSmpRepeat, KrlSmpRepeat, 1);
    sample = new(slot, make_req(UHalf, UHalf, 0, 0, 16384, 0));
    check(sample.qf == 128 && sample.e == -16 && sample.quads[0].step_u == 46341, $sformatf(
          "odd S step %0d", sample.quads[0].step_u));
  endtask

  // Trilinear blend, nearest level and a zero-weight texel's error
  task automatic test_levels();
    krl_smp_slot_t slot = make_slot(2, 2, 3, KrlSmpRgba8, KrlSmpRepeat, KrlSmpRepeat);

    mem = new();
    for (int y = 0; y < 2; y++) for (int x = 0; x < 2; x++) put(slot, 1, x, y, 32'hff00_0033);
    put(slot, 2, 0, 0, 32'hff00_0099);

    // lambda 384: half of level 1 (51) and half of level 2 (153), so 0.4
    expect_color("trilinear", slot, make_req(UHalf, UHalf, 384, 384), KrlSmpStOk, F04, F0, F0, F1);
    slot.mip_linear = 1'b0;
    expect_color("nearest 384", slot, make_req(UHalf, UHalf, 384, 384), KrlSmpStOk, F06, F0, F0,
                 F1);
    expect_color("nearest 383", slot, make_req(UHalf, UHalf, 383, 383), KrlSmpStOk, F02, F0, F0,
                 F1);

    // 16x1 R8: u = 15/32 puts x0 = 7 with fx = 0, so texel 8 in the second line has weight zero
    slot = make_slot(4, 0, 1, KrlSmpR8, KrlSmpRepeat, KrlSmpRepeat);
    mem  = new();
    mem.set_response(AddrW'(64 * (64'h40 + 1)), AxiRespSlverr);
    expect_columns("zero weight", slot, make_req(32'h3ef0_0000, UHalf), 7, 0, 7, 8, 0, 0);
    expect_color("zero-weight texel's error", slot, make_req(32'h3ef0_0000, UHalf), KrlSmpStFetch,
                 F0, F0, F0, F0);
  endtask

  // Huge coordinates, NaN, infinity and a disabled slot on a 4096x1 texture
  task automatic test_coordinates();
    fp32_t huge[6] = '{
        32'h4b80_0000,
        32'hcb80_0000,
        32'h5400_0000,
        32'hd400_0000,
        32'h7180_0000,
        32'hf180_0000
    };
    fp32_t bad[5] = '{32'h7fc0_0000, 32'hffc0_0000, 32'h7f80_0001, 32'h7f80_0000, 32'hff80_0000};
    krl_smp_wrap_e modes[4] = '{KrlSmpRepeat, KrlSmpMirror, KrlSmpEdge, KrlSmpBorder};
    longint unsigned lines[$];

    // Every one is an even integer: repeat and mirror reduce it to 0. Clamps take 2 or -1.
    foreach (modes[m]) begin
      krl_smp_slot_t slot = make_slot(12, 0, 1, KrlSmpR8, modes[m], modes[m]);
      foreach (huge[i]) begin
        krl_smp_req_t req = make_req(huge[i], UHalf);
        bit negative = huge[i][31];
        string label = $sformatf("%s u %h", modes[m].name(), huge[i]);
        krl_smp_model_sample sample = new(slot, req);
        case (modes[m])
          KrlSmpRepeat: expect_columns(label, slot, req, 4095, 128, 4095, 0, 0, 0);
          KrlSmpMirror: expect_columns(label, slot, req, 8191, 128, 0, 0, 0, 0);
          KrlSmpEdge:
          if (negative) expect_columns(label, slot, req, -4097, 128, 0, 0, 0, 0);
          else expect_columns(label, slot, req, 8191, 128, 4095, 4095, 0, 0);
          default:
          if (negative) expect_columns(label, slot, req, -4097, 128, -1, -1, 1, 1);
          else expect_columns(label, slot, req, 8191, 128, -1, -1, 1, 1);
        endcase
        check_value(sample.quads[0].center_x,
                    modes[m] == KrlSmpEdge || modes[m] == KrlSmpBorder ?
                                                  (negative ? -(1 << 20) - 128 : (2 << 20) - 128) :
                                                  -128,
                    {label, " X"});

        // The same along v of a 1x4096 texture
        slot   = make_slot(0, 12, 1, KrlSmpR8, modes[m], modes[m]);
        sample = new(slot, make_req(UHalf, huge[i]));
        check_value(sample.quads[0].center_y,
                    modes[m] == KrlSmpEdge || modes[m] == KrlSmpBorder ?
                                                  (negative ? -(1 << 20) - 128 : (2 << 20) - 128) :
                                                  -128,
                    {label, " Y"});
        slot = make_slot(12, 0, 1, KrlSmpR8, modes[m], modes[m]);
      end
    end

    // With 16 probes, a huge u samples exactly as its reduced value: 0 for repeat and mirror,
    // 2 or -1 for the clamps
    mem = new();
    foreach (modes[m]) begin
      krl_smp_slot_t slot = make_slot(12, 0, 1, KrlSmpRgba8, modes[m], modes[m], 4);
      smp_write_texture(mem, slot);
      foreach (huge[i]) begin
        fp32_t reduced = modes[m] == KrlSmpRepeat || modes[m] == KrlSmpMirror ? 32'h0000_0000 :
            huge[i][31] ? 32'hbf80_0000 : 32'h4000_0000;
        krl_smp_req_t req = make_req(huge[i], UHalf, 3000, 2000, 11000, 0);
        krl_smp_rsp_t seen = smp_expect(slot, req, mem);
        krl_smp_rsp_t expected = smp_expect(
            slot, make_req(reduced, UHalf, 3000, 2000, 11000, 0), mem
        );
        check(seen == expected && smp_quads(slot, req) == 16, $sformatf(
              "16 probes at u %h, %s: %h, expected %h", huge[i], modes[m].name(), seen, expected));
      end
    end

    // Mirror of the odd integer 2^23 + 1 is 1: x = 4095.5, texels 4095 and 4095
    expect_columns("mirror 2^23 + 1", make_slot(12, 0, 1, KrlSmpR8, KrlSmpMirror, KrlSmpMirror),
                   make_req(32'h4b00_0001, UHalf), 4095, 128, 4095, 4095, 0, 0);

    // 0.1 is 13421773 * 2^-27, so u * 2^20 = 104857.6; -0.1 floors to -104858 + 2^20
    begin
      krl_smp_slot_t slot = make_slot(12, 0, 1, KrlSmpR8, KrlSmpRepeat, KrlSmpRepeat);
      krl_smp_model_sample sample = new(slot, make_req(32'h3dcc_cccd, 32'hbdcc_cccd));
      check_value(sample.quads[0].center_x, 104857 - 128, "X of 0.1");
      check_value(smp_center(32'hbdcc_cccd, KrlSmpRepeat, 12), 943718 - 128, "X of -0.1");
      check_value(smp_center(32'h0000_0001, KrlSmpRepeat, 12), -128, "X of 2^-149");
      check_value(smp_center(32'h8000_0001, KrlSmpRepeat, 12), (1 << 20) - 129, "X of -2^-149");
      check_value(smp_center(32'hbf80_0000, KrlSmpEdge, 3), -2048 - 128, "X of -1 clamped");
      check_value(smp_center(32'hbf80_0001, KrlSmpBorder, 3), -2048 - 128, "X below -1");
      check_value(smp_center(32'h4000_0000, KrlSmpEdge, 3), 4096 - 128, "X of 2");
      check_value(smp_center(32'h8000_0000, KrlSmpMirror, 3), -128, "X of -0");
    end

    // NaN and infinity in u or v screen the request, a disabled slot first
    foreach (bad[i]) begin
      krl_smp_slot_t slot = make_slot(12, 0, 1, KrlSmpR8, KrlSmpRepeat, KrlSmpRepeat);
      mem = new();
      expect_color($sformatf("u %h", bad[i]), slot, make_req(bad[i], UHalf), KrlSmpStCoord, F0, F0,
                   F0, F0);
      expect_color($sformatf("v %h", bad[i]), slot, make_req(UHalf, bad[i]), KrlSmpStCoord, F0, F0,
                   F0, F0);
      check_value(smp_quads(slot, make_req(bad[i], UHalf)), 1, "screened quads");
      check_value(smp_lookups(slot, make_req(bad[i], UHalf)), 0, "screened lookups");
      smp_lines(slot, make_req(UHalf, bad[i]), lines);
      check_value(lines.size(), 0, "screened lines");
      slot.enable = 1'b0;
      expect_color($sformatf("disabled, u %h", bad[i]), slot, make_req(bad[i], UHalf), KrlSmpStSlot,
                   F0, F0, F0, F0);
      check_value(smp_quads(slot, make_req(UHalf, UHalf)), 1, "disabled quads");
    end
  endtask

  // The centre from integer FP32 fields against the same reduction in double arithmetic. A
  // double holds every FP32 value and the fractional part of a positive one exactly, but not
  // 1 - 2^-149, so a negative u takes floor(u * 2^k) modulo the period instead.
  task automatic test_center_random();
    krl_smp_wrap_e modes[4] = '{KrlSmpRepeat, KrlSmpMirror, KrlSmpEdge, KrlSmpBorder};
    for (int i = 0; i < 40000; i++) begin
      fp32_t u = $urandom;
      int unsigned size_log2 = $urandom_range(12);
      krl_smp_wrap_e mode = modes[$urandom_range(3)];
      real value;
      real reduced;
      real scale;
      real period;
      longint expected;
      if (i % 2 == 0) u[30:23] = 8'($urandom_range(100, 160));
      if (u[30:23] == 8'hff) continue;
      value  = from_fp32(u);
      scale  = $pow(2.0, real'(size_log2 + 8));
      period = mode == KrlSmpMirror ? 2.0 : 1.0;
      case (mode)
        KrlSmpRepeat, KrlSmpMirror:
        if (value >= 0) reduced = $floor((value - period * $floor(value / period)) * scale);
        else begin
          reduced = $floor(value * scale);
          reduced = reduced - period * scale * $floor(reduced / (period * scale));
        end
        default: reduced = $floor((value < -1.0 ? -1.0 : (value > 2.0 ? 2.0 : value)) * scale);
      endcase
      expected = longint'(reduced) - 128;
      check_value(smp_center(u, mode, size_log2), expected, $sformatf(
                  "X of %h, %s, size 2^%0d", u, mode.name(), size_log2));
    end
  endtask

  initial begin
    test_tables();
    test_rounding_random();
    test_limits();
    test_layout();
    test_huge_repeat();
    test_one_texel();
    test_wrap_edges();
    test_clamped_footprint();
    test_probe_plan();
    test_levels();
    test_coordinates();
    test_center_random();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end
endmodule
