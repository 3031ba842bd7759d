// Probe generator and address unit testbench, checked against the filtering and memory
// layout rules computed from their definitions
module tb_krl_smp_probe
  import krl_pkg::*;
  import krl_smp_pkg::*;
#(
    parameter int unsigned Requests = 20000
);

  localparam krl_smp_cfg_t Cfg = KrlSmpCfgDefault;
  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned DrainLimit = 5000;
  // Cycles from a handshake to the valid of the unit's output
  localparam int unsigned ProbeLatency = 4;
  localparam int unsigned AddrLatency = 6;

  typedef struct {
    krl_smp_addr_quad_t quad;
    logic [3:0]         texel_care;  // texels whose place is checked
  } expect_t;

  logic                               clk;
  logic                               rst_n = 1'b1;
  logic                               req_valid;
  logic                               req_ready;
  krl_smp_req_t                       req;
  krl_smp_slot_t       [NumSlots-1:0] slots;
  logic                               quad_valid;
  logic                               quad_ready;
  krl_smp_probe_quad_t                quad;
  logic                               sample;
  logic                               quad_issued;
  logic                               out_valid;
  logic                               out_ready;
  krl_smp_addr_quad_t                 out;

  krl_smp_probe #(
      .Cfg  (Cfg),
      .req_t(krl_smp_req_t)
  ) u_probe (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_i        (req),
      .slots_i      (slots),
      .quad_valid_o (quad_valid),
      .quad_ready_i (quad_ready),
      .quad_o       (quad),
      .sample_o     (sample),
      .quad_issued_o(quad_issued)
  );

  krl_smp_addr #(
      .Cfg(Cfg)
  ) u_addr (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (quad_valid),
      .in_ready_o (quad_ready),
      .in_i       (quad),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The request handshake of the edge just passed
  logic req_ready_seen;

  always @(posedge clk) req_ready_seen <= req_ready;

  expect_t     expected         [$];
  int unsigned errors;
  int unsigned checked;
  int unsigned accepted;
  int unsigned issued;
  int unsigned expected_quads;
  int unsigned ready_percent;
  int unsigned seen_screened;
  int unsigned seen_no_line;
  int unsigned seen_four_lines;
  int unsigned seen_sixteen;
  int unsigned seen_trilinear;
  int unsigned seen_part_border;
  longint      cycle;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Exact arithmetic helpers
  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
    return q;
  endfunction

  function automatic longint pos_mod(longint a, longint b);
    return a - b * floor_div(a, b);
  endfunction

  function automatic real fp32_value(fp32_t x);
    int  e;
    real m;
    e = int'(x[30:23]);
    m = real'(x[22:0]);
    if (e != 0) m += 8388608.0;
    else e = 1;
    m = m * $pow(2.0, real'(e - 150));
    return x[31] ? -m : m;
  endfunction

  function automatic longint exp_table(int unsigned j);
    return longint'($floor(65536.0 * $pow(2.0, real'(j) / 256.0) + 0.5));
  endfunction

  // floor(u' * 2^20) for the wrap mode
  function automatic longint center_of(fp32_t x, krl_smp_wrap_e wrap);
    real scaled;
    longint floor_value;
    scaled = $floor(fp32_value(x) * 1048576.0);
    if (wrap == KrlSmpEdge || wrap == KrlSmpBorder) begin
      if (scaled < -1048576.0) return -1048576;
      if (scaled > 2097152.0) return 2097152;
      return longint'(scaled);
    end
    // Beyond 2^45 a 24-bit mantissa times 2^20 is a multiple of 2^22
    if (scaled >= 35184372088832.0 || scaled <= -35184372088832.0) return 0;
    floor_value = longint'(scaled);
    return pos_mod(floor_value, wrap == KrlSmpRepeat ? 1048576 : 2097152);
  endfunction

  // Texel for coordinate t by the wrap mode, -1 for the border
  function automatic longint wrap_texel(longint t, int unsigned size_log2, krl_smp_wrap_e wrap);
    longint size;
    longint t2;
    size = longint'(1) << size_log2;
    case (wrap)
      KrlSmpRepeat: return pos_mod(t, size);
      KrlSmpMirror: begin
        t2 = pos_mod(t, 2 * size);
        return t2 < size ? t2 : 2 * size - 1 - t2;
      end
      KrlSmpEdge: return t < 0 ? 0 : t >= size ? size - 1 : t;
      default: return (t < 0 || t >= size) ? -1 : t;
    endcase
  endfunction

  // Texel pair and fraction of one axis
  function automatic void axis_texels(fp32_t coord, krl_smp_wrap_e wrap, int unsigned size_log2,
                                      int signed axis, longint table_value, int exponent, int probe,
                                      output longint texel_a, output longint texel_b,
                                      output int unsigned frac);
    longint center;
    longint x_pos;
    longint magnitude;
    longint step;
    longint position;
    longint p;
    int shift;
    center = center_of(coord, wrap);
    x_pos = floor_div(center * (longint'(1) << (size_log2 + 8)), 1048576) - 128;
    magnitude = (axis < 0 ? -longint'(axis) : longint'(axis)) * table_value;
    shift = exponent + int'(size_log2);
    if (shift >= 0) step = magnitude << shift;
    else if (shift > -63) step = magnitude >> (-shift);
    else step = 0;
    if (axis < 0) step = -step;
    position = 256 * x_pos + longint'(probe) * step;
    if (wrap == KrlSmpRepeat) position = pos_mod(position, longint'(1) << (size_log2 + 16));
    if (wrap == KrlSmpMirror) position = pos_mod(position, longint'(1) << (size_log2 + 17));
    p = floor_div(position, 256);
    frac = 32'(pos_mod(p, 256));
    texel_a = wrap_texel(floor_div(p, 256), size_log2, wrap);
    texel_b = wrap_texel(floor_div(p, 256) + 1, size_log2, wrap);
  endfunction

  // The quads of one request
  function automatic void model(krl_smp_req_t r, krl_smp_slot_t s);
    krl_smp_status_e status;
    int lw, lh, levels, aniso, n, probes, lod, lod_minor, diff, level_pos, l0, f;
    int size_sum, odd, q, qi, qf, exponent, tw, th, tsize;
    int quad_level[2];
    int quad_weight[2];
    int quad_count;
    longint table_value;
    expect_t e;

    lw = int'(s.log2_width);
    lh = int'(s.log2_height);
    levels = int'(s.levels);
    aniso = int'(s.aniso_log2);
    tsize = s.format == KrlSmpR8 ? 1 : s.format == KrlSmpRg8 ? 2 : 4;
    tw = tsize == 4 ? 2 : 3;
    th = tsize == 1 ? 3 : 2;

    if (!s.enable) status = KrlSmpStSlot;
    else if (r.u[30:23] == 8'hff || r.v[30:23] == 8'hff) status = KrlSmpStCoord;
    else status = KrlSmpStOk;

    if (status != KrlSmpStOk) begin
      e = '{default: '0};
      e.quad.tag.id = r.id;
      e.quad.tag.first = 1'b1;
      e.quad.tag.last = 1'b1;
      e.quad.tag.status = status;
      e.quad.tag.level_weight = 9'd256;
      e.quad.tag.probes_log2 = '0;
      e.quad.tag.format = s.format;
      e.quad.texels.border = '1;
      e.quad.texel_size = smp_texel_size(s.format);
      e.texel_care = '0;
      expected.push_back(e);
      expected_quads++;
      return;
    end

    // Probe count and level
    lod = int'(r.lod);
    lod_minor = int'(r.lod_minor);
    diff = lod - lod_minor;
    n = diff <= 0 ? 0 : (diff + 255) / 256;
    if (n > aniso) n = aniso;
    probes = 1 << n;
    level_pos = lod - 256 * n;
    if (lod_minor > level_pos) level_pos = lod_minor;
    if (level_pos < 0) level_pos = 0;
    if (level_pos > 256 * (levels - 1)) level_pos = 256 * (levels - 1);
    if (s.mip_linear) begin
      l0 = level_pos / 256;
      f = level_pos % 256;
      quad_level[0] = l0;
      quad_weight[0] = f == 0 ? 256 : 256 - f;
      quad_level[1] = l0 + 1;
      quad_weight[1] = f;
      quad_count = f == 0 ? 1 : 2;
    end else begin
      quad_level[0] = (level_pos + 128) / 256;
      quad_weight[0] = 256;
      quad_count = 1;
    end

    // Step
    size_sum = lw + lh;
    odd = size_sum % 2;
    q = lod - 256 * n + 128 * odd;
    qi = int'(floor_div(longint'(q), 256));
    qf = q - 256 * qi;
    exponent = qi - (size_sum + odd) / 2 - 15;
    table_value = exp_table(qf);

    for (int k = 0; k < probes; k++) begin
      for (int j = 0; j < quad_count; j++) begin
        int level, wl, hl, probe;
        int unsigned fx, fy;
        longint xa, xb, ya, yb, start, across;
        longint tx[4];
        longint ty[4];
        logic [3:0] banks_used;
        level = quad_level[j];
        wl = lw > level ? lw - level : 0;
        hl = lh > level ? lh - level : 0;
        probe = 2 * k - (probes - 1);
        axis_texels(r.u, s.wrap_u, wl, int'(r.axis_u), table_value, exponent, probe, xa, xb, fx);
        axis_texels(r.v, s.wrap_v, hl, int'(r.axis_v), table_value, exponent, probe, ya, yb, fy);

        e = '{default: '0};
        e.quad.tag.id = r.id;
        e.quad.tag.first = k == 0 && j == 0;
        e.quad.tag.last = k == probes - 1 && j == quad_count - 1;
        e.quad.tag.status = KrlSmpStOk;
        e.quad.tag.level_weight = 9'(quad_weight[j]);
        e.quad.tag.probes_log2 = 3'(n);
        e.quad.tag.format = s.format;
        e.quad.texel_size = smp_texel_size(s.format);
        e.quad.texels.frac_u = 8'(fx);
        e.quad.texels.frac_v = 8'(fy);

        // Level start by the sum over the levels before it
        start = longint'(s.base_line);
        for (int i = 0; i < level; i++) begin
          int a, b;
          a = lw - i - tw;
          b = lh - i - th;
          start += longint'(1) << ((a > 0 ? a : 0) + (b > 0 ? b : 0));
        end
        across = longint'(1) << (wl - tw > 0 ? wl - tw : 0);

        tx = '{xa, xb, xa, xb};
        ty = '{ya, ya, yb, yb};
        banks_used = '0;
        for (int t = 0; t < 4; t++) begin
          longint byte_addr, line, in_x, in_y;
          int bank;
          if (tx[t] < 0 || ty[t] < 0) begin
            e.quad.texels.border[t] = 1'b1;
            continue;
          end
          e.texel_care[t] = 1'b1;
          in_x = tx[t] % (longint'(1) << tw);
          in_y = ty[t] % (longint'(1) << th);
          byte_addr = 64 * (start + (ty[t] >> th) * across + (tx[t] >> tw)) +
              tsize * (in_y * (longint'(1) << tw) + in_x);
          line = byte_addr >> 6;
          bank = int'(((ty[t] >> th) % 2) * 2 + (tx[t] >> tw) % 2);
          e.quad.texels.tag_bank[t] = 2'(bank);
          e.quad.texels.data_bank[t] = 2'((ty[t] % 2) * 2 + tx[t] % 2);
          e.quad.texels.entry[t] = 4'((in_y >> 1) * ((longint'(1) << tw) / 2) + (in_x >> 1));
          if (byte_addr % 64 != tsize * (in_y * (longint'(1) << tw) + in_x)) begin
            fail("model: texel outside its line");
          end
          if (banks_used[bank] && e.quad.line_addr[bank] != LineAddrW'(line)) begin
            fail($sformatf("model: two lines in tag bank %0d", bank));
          end
          banks_used[bank] = 1'b1;
          e.quad.line_valid[bank] = 1'b1;
          e.quad.line_addr[bank] = LineAddrW'(line);
        end
        expected.push_back(e);
        expected_quads++;
      end
    end
  endfunction

  function automatic void check(krl_smp_addr_quad_t got);
    expect_t e;
    krl_smp_addr_quad_t want;
    bit bad;
    if (expected.size() == 0) begin
      fail("quad with nothing expected");
      return;
    end
    e = expected.pop_front();
    want = e.quad;
    bad = got.tag != want.tag || got.texel_size != want.texel_size ||
        got.line_valid != want.line_valid || got.texels.border != want.texels.border;
    if (want.tag.status == KrlSmpStOk) begin
      bad |= got.texels.frac_u != want.texels.frac_u || got.texels.frac_v != want.texels.frac_v;
    end
    for (int t = 0; t < 4; t++) begin
      if (e.texel_care[t]) begin
        bad |= got.texels.tag_bank[t] != want.texels.tag_bank[t] ||
            got.texels.data_bank[t] != want.texels.data_bank[t] ||
            got.texels.entry[t] != want.texels.entry[t];
      end
    end
    for (int b = 0; b < 4; b++) begin
      if (want.line_valid[b]) bad |= got.line_addr[b] != want.line_addr[b];
    end
    if (want.tag.status != KrlSmpStOk) seen_screened++;
    else if (want.line_valid == '0) seen_no_line++;
    else if ($countones(want.line_valid) == 4) seen_four_lines++;
    if (want.tag.first && want.tag.probes_log2 == 3'd4) seen_sixteen++;
    if (want.tag.level_weight != 9'd256) seen_trilinear++;
    if (want.texels.border != '0 && want.texels.border != '1) seen_part_border++;
    if (bad) begin
      fail($sformatf("quad %0d mismatch\n  got  %p\n  want %p", checked, got, want));
    end
    checked++;
  endfunction

  // Stimulus
  function automatic fp32_t random_coord();
    int unsigned pick;
    fp32_t x;
    pick = $urandom_range(99);
    x = $urandom();
    if (pick < 40) begin
      // Within [-3, 3]
      x[30:23] = 8'(118 + $urandom_range(9));
    end else if (pick < 50) begin
      x[30:23] = 8'(127 + $urandom_range(1));
      if ($urandom_range(1) == 1) x[22:0] = '0;
    end else if (pick < 60) begin
      // Huge
      case ($urandom_range(
          3
      ))
        0: x[30:23] = 8'(127 + 24);
        1: x[30:23] = 8'(127 + 41);
        2: x[30:23] = 8'(127 + 100);
        default: x[30:23] = 8'(140 + $urandom_range(20));
      endcase
      if ($urandom_range(1) == 1) x[22:0] = '0;
    end else if (pick < 66) begin
      // Subnormal or zero
      x[30:23] = '0;
      if ($urandom_range(3) == 0) x[22:0] = '0;
    end else if (pick < 68) begin
      // NaN or infinity
      x[30:23] = 8'hff;
      if ($urandom_range(1) == 1) x[22:0] = '0;
    end else if (pick < 75) begin
      // Exact small fractions
      x = {$urandom_range(1) == 1, 8'(120 + $urandom_range(8)), 23'($urandom() & 32'h7f_0000)};
    end else if (pick < 85) begin
      x[30:23] = 8'(96 + $urandom_range(40));
    end
    return x;
  endfunction

  function automatic krl_smp_slot_t random_slot();
    krl_smp_slot_t s;
    int unsigned   lmax;
    s.enable = $urandom_range(15) != 0;
    s.base_line = LineAddrW'({$urandom(), $urandom()});
    if ($urandom_range(3) == 0) s.base_line[LineAddrW-1:20] = '1;
    s.log2_width  = 4'($urandom_range(3) == 0 ? $urandom_range(2) : $urandom_range(12));
    s.log2_height = 4'($urandom_range(3) == 0 ? $urandom_range(2) : $urandom_range(12));
    if ($urandom_range(7) == 0) s.log2_height = 4'(12 - $urandom_range(1));
    lmax = 32'(s.log2_width > s.log2_height ? s.log2_width : s.log2_height) + 1;
    s.levels = 4'($urandom_range(2) == 0 ? lmax : 1 + $urandom_range(lmax - 1));
    s.format = krl_smp_format_e'($urandom_range(3));
    s.wrap_u = krl_smp_wrap_e'($urandom_range(3));
    s.wrap_v = krl_smp_wrap_e'($urandom_range(3));
    s.aniso_log2 = 3'($urandom_range(4));
    s.mip_linear = $urandom_range(1) == 1;
    return s;
  endfunction

  // The last slot holds one level of a long texture, for footprints clamped to it
  localparam int unsigned FootprintSlot = NumSlots - 1;

  function automatic krl_smp_slot_t footprint_slot();
    krl_smp_slot_t s;
    s = random_slot();
    s.enable = 1'b1;
    s.log2_width = 4'(12 - $urandom_range(2));
    s.log2_height = 4'($urandom_range(3));
    if ($urandom_range(1) == 1) {s.log2_width, s.log2_height} = {s.log2_height, s.log2_width};
    s.levels = 4'(1 + $urandom_range(1));
    s.aniso_log2 = 3'(4);
    if ($urandom_range(3) != 0) s.wrap_u = krl_smp_wrap_e'(2 + $urandom_range(1));
    if ($urandom_range(3) != 0) s.wrap_v = krl_smp_wrap_e'(2 + $urandom_range(1));
    return s;
  endfunction

  function automatic krl_smp_slot_t any_slot(int unsigned index);
    return index == FootprintSlot ? footprint_slot() : random_slot();
  endfunction

  function automatic krl_smp_req_t random_req();
    krl_smp_req_t r;
    int unsigned  pick;
    r.id = 8'($urandom());
    r.slot = 4'($urandom());
    r.u = random_coord();
    r.v = random_coord();
    pick = $urandom_range(11);
    if (pick < 2) begin
      r.lod = 14'($urandom());
      r.lod_minor = 14'($urandom());
    end else if (pick < 4) begin
      // Isotropic
      r.lod = 14'(int'($urandom_range(3800)) - 300);
      r.lod_minor = r.lod;
    end else if (pick < 6) begin
      // Footprints up to the s5.8 maximum on the clamped slot
      r.slot = 4'(FootprintSlot);
      r.lod = 14'(3000 + $urandom_range(5191));
      r.lod_minor = 14'(int'(r.lod) - 1024 - int'($urandom_range(300)));
    end else if (pick < 7) begin
      // Huge footprint on a small level range
      r.lod = 14'(5000 + $urandom_range(3191));
      r.lod_minor = 14'(int'(r.lod) - int'($urandom_range(1100)));
    end else begin
      r.lod = 14'(int'($urandom_range(3800)) - 300);
      r.lod_minor = 14'(int'(r.lod) - int'($urandom_range(1200)) + 100);
    end
    r.axis_u = 16'($urandom());
    r.axis_v = 16'($urandom());
    if ($urandom_range(9) == 0) r.axis_u = 16'h8000;
    if ($urandom_range(9) == 0) r.axis_v = $urandom_range(1) == 1 ? 16'h4000 : 16'h0000;
    return r;
  endfunction

  // Handshakes are sampled at the clock edge and inputs change just after it
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (req_valid && req_ready) begin
        model(req, slots[req.slot]);
        accepted++;
      end
      if (out_valid && out_ready) check(out);
      if (sample != (req_valid && req_ready)) fail("sample event");
      if (quad_issued) issued++;
    end
  end

  initial begin
    int unsigned sent;
    int unsigned wait_cycles;
    bit reset_done;
    errors = 0;
    seen_screened = 0;
    seen_no_line = 0;
    seen_four_lines = 0;
    seen_sixteen = 0;
    seen_trilinear = 0;
    seen_part_border = 0;
    checked = 0;
    accepted = 0;
    issued = 0;
    expected_quads = 0;
    cycle = 0;
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    out_ready = 1'b0;
    for (int unsigned i = 0; i < NumSlots; i++) slots[i] = any_slot(i);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Request ready is low in the first cycle after reset, and a request presented then waits
    if (req_ready) fail("request ready in the first cycle after reset");
    req = random_req();
    req.slot = 4'(FootprintSlot);
    req_valid = 1'b1;
    out_ready = 1'b1;
    @(posedge clk);
    #1;
    if (!req_ready) fail("request ready low in the second cycle after reset");

    // Latency of a lone one-quad sample through both units
    @(posedge clk);
    #1;
    req_valid   = 1'b0;
    wait_cycles = 0;
    while (!quad_valid && wait_cycles < DrainLimit) begin
      @(posedge clk);
      #1;
      wait_cycles++;
    end
    if (wait_cycles + 1 != ProbeLatency) begin
      fail($sformatf("probe latency %0d, expected %0d", wait_cycles + 1, ProbeLatency));
    end
    wait_cycles = 0;
    while (!out_valid && wait_cycles < DrainLimit) begin
      @(posedge clk);
      #1;
      wait_cycles++;
    end
    if (wait_cycles != AddrLatency) begin
      fail($sformatf("address unit latency %0d, expected %0d", wait_cycles, AddrLatency));
    end
    repeat (20) @(posedge clk);
    #1;

    sent = 0;
    reset_done = 1'b0;
    ready_percent = 80;
    while (sent < Requests) begin
      @(posedge clk);
      #1;
      if (req_valid && req_ready_seen) begin
        req_valid = 1'b0;
        sent++;
      end

      // Reset once in mid-traffic, which drops every sample in flight
      if (!reset_done && sent >= Requests / 2 && expected.size() > 4) begin
        reset_done = 1'b1;
        rst_n = 1'b0;
        req_valid = 1'b0;
        expected.delete();
        issued = 0;
        expected_quads = 0;
        @(posedge clk);
        #1;
        if (req_ready || quad_valid || out_valid) fail("valid or ready high in reset");
        @(posedge clk);
        #1;
        rst_n = 1'b1;
        if (req_ready) fail("request ready in the first cycle after a reset");
      end
      if (sent % 2000 == 0) ready_percent = $urandom_range(20, 100);
      if ($urandom_range(199) == 0) begin
        int unsigned index;
        index = $urandom_range(NumSlots - 1);
        slots[index] = any_slot(index);
      end
      if (!req_valid && $urandom_range(99) < 85) begin
        req = random_req();
        req_valid = 1'b1;
      end
      out_ready = $urandom_range(99) < ready_percent;
    end
    req_valid   = 1'b0;
    out_ready   = 1'b1;

    wait_cycles = 0;
    while (expected.size() != 0 && wait_cycles < DrainLimit) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (10) @(posedge clk);

    if (!reset_done) fail("the reset in mid-traffic never happened");
    if (expected.size() != 0) fail($sformatf("%0d quads never came out", expected.size()));
    if (issued != expected_quads) begin
      fail($sformatf("%0d quads issued, %0d expected", issued, expected_quads));
    end
    $display("requests %0d, quads %0d checked, errors %0d", accepted, checked, errors);
    $display("quads: %0d screened, %0d with no line, %0d with four lines, %0d trilinear,",
             seen_screened, seen_no_line, seen_four_lines, seen_trilinear);
    $display("  %0d partly on the border; %0d samples of 16 probes", seen_part_border,
             seen_sixteen);
    if (errors == 0 && checked > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
