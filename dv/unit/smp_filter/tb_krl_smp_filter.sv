// Filter unit testbench, standing in for the data unit and the response side
module tb_krl_smp_filter
  import krl_pkg::*;
  import krl_smp_pkg::*;
  import tb_smp_filter_pkg::*;
#(
    parameter int unsigned RspDepth = KrlSmpCfgDefault.rsp_depth,
    parameter int unsigned RandomSamples = 4000
);

  function automatic krl_smp_cfg_t with_depth(krl_smp_cfg_t base, int unsigned depth);
    krl_smp_cfg_t cfg;
    cfg = base;
    cfg.rsp_depth = depth;
    return cfg;
  endfunction

  localparam krl_smp_cfg_t Cfg = with_depth(KrlSmpCfgDefault, RspDepth);
  localparam int unsigned Latency = 11;
  localparam int unsigned FullWeight = 256;
  localparam int unsigned MaxWeight = 2 ** WeightW - 1;
  localparam int unsigned WideQuads = 16;
  localparam int unsigned DrainLimit = 20000;

  class Sample;
    krl_smp_texels_t quads[$];
    krl_smp_rsp_t    expected;
    longint unsigned total[NumChannels];
  endclass

  typedef enum int {
    TexRandom,
    TexOnes,
    TexZeros,
    TexBorder,
    TexMixed
  } texel_mode_e;

  logic            clk;
  logic            rst_n = 1'b1;
  logic            in_valid;
  krl_smp_texels_t in_texels;
  logic            rsp_valid;
  logic            rsp_ready;
  krl_smp_rsp_t    rsp;

  krl_smp_filter #(
      .Cfg  (Cfg),
      .rsp_t(krl_smp_rsp_t)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_i       (in_texels),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready),
      .rsp_o      (rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model state
  longint unsigned srgb_table    [256];
  Sample           to_send       [  $];
  Sample           expected      [  $];
  Sample           current;
  int unsigned     quad_index;
  int unsigned     credits;

  // Traffic knobs
  int unsigned     send_percent;
  int unsigned     ready_percent;

  // Observation
  longint          cycle;
  int unsigned     errors;
  int unsigned     responses;
  int unsigned     statuses      [  4];
  int unsigned     sent_samples;
  bit              prev_valid;
  bit              prev_ready;
  krl_smp_rsp_t    prev_rsp;
  bit              in_reset;
  int unsigned     reset_edges;

  function automatic void fail(string msg);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Channel codes of a texel, (code, scale is 65536)
  function automatic void texel_codes(krl_smp_format_e format, logic [TexelW-1:0] texel, bit border,
                                      output longint unsigned codes[NumChannels]);
    longint unsigned b[4];
    longint unsigned e[4];
    for (int i = 0; i < 4; i++) begin
      b[i] = 64'(texel[8*i+:8]);
      e[i] = srgb_table[texel[8*i+:8]];
    end
    case (format)
      KrlSmpR8: codes = '{b[0], 0, 0, 255};
      KrlSmpRg8: codes = '{b[0], b[1], 0, 255};
      KrlSmpRgba8: codes = '{b[0], b[1], b[2], b[3]};
      default: codes = '{e[0], e[1], e[2], b[3]};
    endcase
    if (border) codes = '{0, 0, 0, 0};
  endfunction

  // Sum of one quad into the sample, status merged, and the expected response
  function automatic void add_quad(Sample s, krl_smp_texels_t q);
    longint unsigned codes[NumChannels];
    longint unsigned fx;
    longint unsigned fy;
    longint unsigned weight[QuadTexels];
    longint unsigned quad_sum;
    fx = 64'(q.frac_u);
    fy = 64'(q.frac_v);
    weight = '{(256 - fx) * (256 - fy), fx * (256 - fy), (256 - fx) * fy, fx * fy};
    for (int ch = 0; ch < NumChannels; ch++) begin
      quad_sum = 0;
      for (int t = 0; t < QuadTexels; t++) begin
        texel_codes(q.tag.format, q.texel[t], q.border[t], codes);
        quad_sum += weight[t] * codes[ch];
      end
      s.total[ch] += quad_sum * longint'(q.tag.level_weight);
    end
    if (s.quads.size() == 0 || s.expected.status == KrlSmpStOk) s.expected.status = q.tag.status;
    s.quads.push_back(q);
  endfunction

  function automatic void finish_sample(Sample s);
    bit srgb;
    srgb = s.quads[0].tag.format == KrlSmpSrgba8;
    s.quads[0].tag.first = 1'b1;
    s.quads[s.quads.size()-1].tag.last = 1'b1;
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (s.total[ch] >= 64'd1 << 45) $fatal(1, "finish_sample: sum %0d too large", s.total[ch]);
      s.expected.color[ch] = s.expected.status != KrlSmpStOk ? '0 : expected_value(
          s.total[ch], srgb && ch < NumChannels - 1, 32'(s.quads[0].tag.probes_log2));
    end
    to_send.push_back(s);
  endfunction

  function automatic logic [TexelW-1:0] draw_texel(texel_mode_e mode);
    case (mode)
      TexOnes: return '1;
      TexZeros: return '0;
      TexMixed:
      return {coin() ? 8'hff : 8'h00, coin() ? 8'hff : 8'h00, 8'($urandom), coin() ? 8'hff : 8'h01};
      default: return $urandom;
    endcase
  endfunction

  function automatic logic [SubW-1:0] draw_frac();
    case ($urandom_range(
        7
    ))
      0: return '0;
      1: return '1;
      2: return 8'd128;
      default: return 8'($urandom);
    endcase
  endfunction

  function automatic krl_smp_texels_t draw_quad(int unsigned id, krl_smp_format_e format,
                                                int unsigned n, int unsigned level_weight,
                                                texel_mode_e mode, krl_smp_status_e status);
    krl_smp_texels_t q;
    q                  = '0;
    q.tag.id           = SmpIdW'(id);
    q.tag.status       = status;
    q.tag.level_weight = WeightW'(level_weight);
    q.tag.probes_log2  = AnisoW'(n);
    q.tag.format       = format;
    q.frac_u           = mode == TexOnes || mode == TexZeros ? 8'($urandom) : draw_frac();
    q.frac_v           = mode == TexOnes || mode == TexZeros ? 8'($urandom) : draw_frac();
    for (int t = 0; t < QuadTexels; t++) begin
      q.texel[t]  = draw_texel(mode);
      q.border[t] = mode == TexBorder || (mode == TexMixed && $urandom_range(3) == 0);
    end
    return q;
  endfunction

  // A sample as the probe generator issues it: N probes, one or two levels each
  function automatic Sample make_sample(krl_smp_format_e format, int unsigned n, int unsigned frac,
                                        texel_mode_e mode, int unsigned fetch_percent);
    Sample s;
    int unsigned id;
    krl_smp_status_e status;
    s = new();
    id = $urandom_range(255);
    s.expected = '0;
    s.expected.id = SmpIdW'(id);
    for (int ch = 0; ch < NumChannels; ch++) s.total[ch] = 0;
    for (int k = 0; k < (1 << n); k++) begin
      status = $urandom_range(99) < fetch_percent ? KrlSmpStFetch : KrlSmpStOk;
      if (frac == 0) begin
        add_quad(s, draw_quad(id, format, n, FullWeight, mode, status));
      end else begin
        add_quad(s, draw_quad(id, format, n, FullWeight - frac, mode, status));
        status = $urandom_range(99) < fetch_percent ? KrlSmpStFetch : KrlSmpStOk;
        add_quad(s, draw_quad(id, format, n, frac, mode, status));
      end
    end
    return s;
  endfunction

  // A screened request: one quad with its error and texels that were never read
  function automatic Sample make_screened();
    Sample s;
    krl_smp_texels_t q;
    s = new();
    s.expected = '0;
    s.expected.id = SmpIdW'($urandom);
    for (int ch = 0; ch < NumChannels; ch++) s.total[ch] = 0;
    q = draw_quad(
        32'(s.expected.id),
        krl_smp_format_e'($urandom_range(
            3
        )),
        $urandom_range(
            4
        ),
        $urandom_range(
            MaxWeight
        ),
        TexRandom,
        coin() ? KrlSmpStCoord : KrlSmpStSlot
    );
    add_quad(s, q);
    return s;
  endfunction

  // Out of the probe generator's range: level weights up to 511 and up to 16 quads with N = 1,
  // so the sums reach the top of their 45 bits
  function automatic Sample make_wide(krl_smp_format_e format, int unsigned quads, bit heaviest,
                                      texel_mode_e mode);
    Sample s;
    int unsigned id;
    krl_smp_texels_t q;
    s = new();
    id = $urandom_range(255);
    s.expected = '0;
    s.expected.id = SmpIdW'(id);
    for (int ch = 0; ch < NumChannels; ch++) s.total[ch] = 0;
    for (int k = 0; k < quads; k++) begin
      q = draw_quad(id, format, 0, heaviest ? MaxWeight : $urandom_range(MaxWeight), mode,
                    KrlSmpStOk);
      if (heaviest) begin
        q.frac_u = '0;
        q.frac_v = '0;
      end
      add_quad(s, q);
    end
    return s;
  endfunction

  function automatic bit coin();
    return $urandom_range(1) != 0;
  endfunction

  function automatic krl_smp_format_e random_format();
    return krl_smp_format_e'($urandom_range(3));
  endfunction

  function automatic texel_mode_e random_mode();
    case ($urandom_range(
        9
    ))
      0: return TexOnes;
      1: return TexZeros;
      2: return TexBorder;
      3, 4: return TexMixed;
      default: return TexRandom;
    endcase
  endfunction

  function automatic void queue_random_sample();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 4) begin
      finish_sample(make_screened());
    end else if (pick < 10) begin
      finish_sample(make_wide(random_format(), $urandom_range(WideQuads, 1), 1'b0, random_mode()));
    end else begin
      finish_sample(make_sample(
                    random_format(),
                    $urandom_range(
                        4
                    ),
                    coin() ? 0 : $urandom_range(
                        255, 1
                    ),
                    random_mode(),
                    pick < 16 ? 10 : 0
                    ));
    end
  endfunction

  // Data unit: one quad per clock at most, a last quad only against a credit
  always @(negedge clk) begin
    bit send;
    send = 1'b0;
    if (rst_n && !in_reset) begin
      if (current == null && to_send.size() != 0) begin
        current    = to_send.pop_front();
        quad_index = 0;
      end
      if (current != null && $urandom_range(99) < send_percent) begin
        send = quad_index + 1 < current.quads.size() || credits > 0;
      end
    end
    in_valid <= send;
    if (send) begin
      in_texels <= current.quads[quad_index];
      if (quad_index == 0) begin
        expected.push_back(current);
        sent_samples++;
      end
      quad_index++;
      if (quad_index == current.quads.size()) current = null;
    end else begin
      // Nothing on the bus is meaningful without valid
      in_texels <= $bits(
          krl_smp_texels_t
      )'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
    end
    rsp_ready <= $urandom_range(99) < ready_percent;
  end

  // Credits back per accepted response
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      credits <= RspDepth;
    end else begin
      credits <= credits + int'(rsp_valid && rsp_ready) - int'(in_valid && in_texels.tag.last);
    end
  end

  // Response checks
  always @(posedge clk) begin
    if (!rst_n) begin
      // Outputs are checked in reset once a clock edge has seen it
      if (reset_edges != 0 && rsp_valid !== 1'b0) fail("response valid in reset");
      reset_edges <= reset_edges + 1;
      prev_valid  <= 1'b0;
    end else begin
      if (prev_valid && !prev_ready && (!rsp_valid || rsp !== prev_rsp)) begin
        fail("response changed or dropped while held");
      end
      reset_edges <= 0;
      prev_valid <= rsp_valid;
      prev_ready <= rsp_ready;
      prev_rsp <= rsp;
      if (rsp_valid && rsp_ready) begin
        Sample s;
        if (expected.size() == 0) begin
          fail("response with nothing expected");
        end else begin
          s = expected.pop_front();
          if (rsp !== s.expected) begin
            fail($sformatf(
                 "got id %h status %0d color %h %h %h %h, expected id %h status %0d color %h %h %h %h (sums %0d %0d %0d %0d, format %0d, n %0d)",
                 rsp.id,
                 rsp.status,
                 rsp.color[0],
                 rsp.color[1],
                 rsp.color[2],
                 rsp.color[3],
                 s.expected.id,
                 s.expected.status,
                 s.expected.color[0],
                 s.expected.color[1],
                 s.expected.color[2],
                 s.expected.color[3],
                 s.total[0],
                 s.total[1],
                 s.total[2],
                 s.total[3],
                 s.quads[0].tag.format,
                 s.quads[0].tag.probes_log2
                 ));
          end
          responses++;
          statuses[rsp.status]++;
        end
      end
    end
  end

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while ((to_send.size() != 0 || current != null || expected.size() != 0) &&
           waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    if (waited == DrainLimit) fail("responses missing after the drain limit");
  endtask

  // Samples queued during reset go out from the first cycle after it
  task automatic reset_dut(int unsigned cycles);
    @(negedge clk);
    in_reset = 1'b1;
    rst_n    = 1'b0;
    to_send.delete();
    expected.delete();
    current = null;
    for (int i = 0; i < 4; i++) queue_random_sample();
    repeat (cycles) @(posedge clk);
    #1;
    rst_n    = 1'b1;
    in_reset = 1'b0;
  endtask

  // Latency from a last quad to its response, idle pipeline and ready high
  task automatic measure_latency();
    int unsigned cycles;
    ready_percent = 100;
    send_percent  = 100;
    finish_sample(make_sample(KrlSmpRgba8, 0, 0, TexRandom, 0));
    @(posedge clk);
    while (!in_valid) @(posedge clk);
    cycles = 0;
    while (!rsp_valid) begin
      @(posedge clk);
      cycles++;
    end
    $display("latency: %0d cycles from the last quad's in_valid_i to rsp_valid_o", cycles);
    if (cycles != Latency) fail($sformatf("latency %0d, expected %0d", cycles, Latency));
    drain();
  endtask

  task automatic directed_extremes();
    Sample s;
    send_percent  = 100;
    ready_percent = 100;

    // A = 0: zero texels, every texel border, and R8 with its alpha of one
    finish_sample(make_sample(KrlSmpRgba8, 0, 0, TexZeros, 0));
    finish_sample(make_sample(KrlSmpSrgba8, 2, 77, TexBorder, 0));
    finish_sample(make_sample(KrlSmpR8, 4, 0, TexBorder, 0));
    finish_sample(make_sample(KrlSmpR8, 1, 0, TexZeros, 0));

    // Every texel 255: exactly one, up to the largest sum of 2^44 (sRGB, 16 trilinear probes)
    for (int n = 0; n <= AnisoLog2Max; n++) begin
      for (int f = 0; f < 2; f++) begin
        for (int fmt = 0; fmt < 4; fmt++) begin
          s = make_sample(krl_smp_format_e'(fmt), n, f != 0 ? $urandom_range(255, 1) : 0, TexOnes,
                          0);
          finish_sample(s);
          // R8 and RG8 leave their missing channels at zero
          for (int ch = 0; ch < NumChannels; ch++) begin
            if (s.expected.color[ch] != (ch <= fmt || ch == NumChannels - 1 ? Fp32One : '0)) begin
              fail("all-255 sample is not one");
            end
          end
        end
      end
    end
    s = make_sample(KrlSmpSrgba8, AnisoLog2Max, 1, TexOnes, 0);
    finish_sample(s);
    if (s.total[0] != 64'd1 << 44) fail("the largest sum is not 2^44");

    // Sums near 2^45, out of the probe generator's range
    for (int fmt = 0; fmt < 4; fmt++) begin
      finish_sample(make_wide(krl_smp_format_e'(fmt), WideQuads, 1'b1, TexOnes));
      finish_sample(make_wide(krl_smp_format_e'(fmt), WideQuads, 1'b1, TexMixed));
    end

    // Status merge: the first error wins, and screened requests
    s = make_sample(KrlSmpRgba8, 3, 100, TexRandom, 0);
    s.quads[3].tag.status = KrlSmpStFetch;
    s.quads[9].tag.status = KrlSmpStCoord;
    s.expected.status = KrlSmpStFetch;
    s.expected.color = '0;
    finish_sample(s);
    for (int i = 0; i < 4; i++) finish_sample(make_screened());
    drain();
  endtask

  task automatic random_phase(int unsigned samples, int unsigned send, int unsigned ready);
    send_percent  = send;
    ready_percent = ready;
    for (int i = 0; i < samples; i++) begin
      queue_random_sample();
      // Keep the generator a little ahead of the driver
      while (to_send.size() > 8) @(negedge clk);
    end
    drain();
  endtask

  initial begin
    errors        = 0;
    responses     = 0;
    sent_samples  = 0;
    cycle         = 0;
    credits       = RspDepth;
    in_reset      = 1'b0;
    reset_edges   = 0;
    current       = null;
    send_percent  = 0;
    ready_percent = 0;
    for (int c = 0; c < 256; c++) srgb_table[c] = 64'(srgb_entry(c));
    if (srgb_table[0] != 0 || srgb_table[255] != 65536) $fatal(1, "sRGB table ends");

    rst_n    = 1'b0;
    in_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    measure_latency();
    directed_extremes();

    random_phase(RandomSamples, 100, 100);
    random_phase(RandomSamples / 2, 70, 30);
    // The response side stalls long enough for the credits to run out
    random_phase(RandomSamples / 4, 100, 5);
    random_phase(RandomSamples / 4, 30, 90);

    // Reset under traffic, then a quad in the first cycle after reset
    send_percent  = 100;
    ready_percent = 20;
    for (int i = 0; i < 50; i++) queue_random_sample();
    repeat (200) @(negedge clk);
    reset_dut(3);
    @(posedge clk);
    if (rsp_valid !== 1'b0) fail("response valid in the first cycle after reset");
    if (in_valid !== 1'b1) fail("no quad in the first cycle after reset");
    random_phase(RandomSamples / 4, 90, 60);

    $display("filter: %0d samples sent, %0d responses (ok %0d, coord %0d, slot %0d, fetch %0d)",
             sent_samples, responses, statuses[0], statuses[1], statuses[2], statuses[3]);
    if (errors == 0) $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
