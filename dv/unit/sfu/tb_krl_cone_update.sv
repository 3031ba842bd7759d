// Cone update unit testbench against a real-arithmetic model of the λ rules, in the
// base build and in the build with the anisotropic footprint and the curvature term
module tb_krl_cone_update;
  import krl_pkg::*;

  localparam krl_cfg_t TbCfg = KrlCfgMin;
  localparam krl_cfg_t FeatCfg = '{
      num_tags: 128,
      num_warps: 32,
      num_attr_ids: 16,
      num_desc_entries: 64,
      num_groups: 64,
      num_levels: 16,
      en_aniso: 1'b1,
      en_curvature: 1'b1,
      en_gate: 1'b0
  };
  localparam logic [AxisW-1:0] AxisOne = 16'h4000;
  localparam int unsigned TagW = tag_w(TbCfg);
  localparam int unsigned Latency = 3;
  // gamma_out and the axis of a hit come this many cycles after it
  localparam int unsigned LateDelay = 2;
  localparam int unsigned HistDepth = 8;
  localparam int unsigned NumHits = 400000;
  localparam real LogScale = 2.0 ** LogFracW;
  localparam real LodScale = 2.0 ** LodFracW;
  localparam int LodLowest = -(2 ** (LodW - 1));
  localparam int LodHighest = 2 ** (LodW - 1) - 1;
  localparam krl_log_t LogMin = {1'b1, {(LogW - 1) {1'b0}}};
  localparam krl_log_t LogMax = {1'b0, {(LogW - 1) {1'b1}}};

  // Coverage bins of the model
  typedef enum int {
    CovRaw,
    CovBelowMin,
    CovAboveMax,
    CovMinAboveMax,
    CovNdClamped,
    CovCdZero,
    CovWZero,
    CovSaturated,
    CovSecondary,
    CovHalfTie,
    CovMinorLimited,
    CovMinorAtNdClamp,
    CovMinorBelowMin,
    CovMinorAboveMax,
    CovMinorRaw,
    NumCov
  } cov_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  krl_attr_out_t in;
  krl_lod_regs_t regs;
  logic out_valid;
  logic [TagW-1:0] out_tag;
  krl_result_t out;
  logic feat_valid;
  logic [TagW-1:0] feat_tag;
  krl_result_t feat_out;

  krl_cone_update #(
      .Cfg(TbCfg)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_i       (in),
      .regs_i     (regs),
      .out_valid_o(out_valid),
      .out_tag_o  (out_tag),
      .out_o      (out)
  );

  krl_cone_update #(
      .Cfg(FeatCfg)
  ) dut_feat (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_i       (in),
      .regs_i     (regs),
      .out_valid_o(feat_valid),
      .out_tag_o  (feat_tag),
      .out_o      (feat_out)
  );

  always #1 clk = ~clk;

  typedef struct {
    logic valid;
    logic [TagW-1:0] tag;
    krl_result_t result;
    krl_result_t feat;
  } expect_t;

  expect_t hist[HistDepth];
  krl_attr_out_t late_hist[LateDelay];
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned status_seen[16];
  int unsigned cov[NumCov];
  int unsigned checked = 0;

  function automatic real log_real(krl_log_t value);
    return real'(value) / LogScale;
  endfunction

  function automatic int clamp_lod(int value, krl_lod_regs_t r);
    int lo;
    int hi;
    lo = int'(r.lod_min);
    hi = int'(r.lod_max);
    if (value < lo) value = lo;
    if (value > hi) value = hi;
    return value;
  endfunction

  // Reference model of the rules, in real arithmetic
  // Rounding, saturation and clamp of a level
  function automatic int finish_lod(real x, krl_lod_regs_t r, bit count);
    real rounded;
    int  lod;
    rounded = $floor(x * LodScale + 0.5);
    if (rounded < real'(LodLowest)) lod = LodLowest;
    else if (rounded > real'(LodHighest)) lod = LodHighest;
    else lod = int'(rounded);
    if (count) begin
      if (lod < int'(r.lod_min)) cov[CovMinorBelowMin]++;
      else if (lod > int'(r.lod_max)) cov[CovMinorAboveMax]++;
      else cov[CovMinorRaw]++;
    end
    return clamp_lod(lod, r);
  endfunction

  // With both features: lod_minor, the axis by status and gamma_out from the attribute phase
  function automatic krl_result_t model_feat(krl_attr_out_t hit, krl_lod_regs_t r);
    krl_result_t res;
    real nd, x, minor_nd;
    int lo, hi;
    res = model(hit, r);
    lo  = int'(r.lod_min);
    hi  = int'(r.lod_max);
    if (status_is_error(res.status)) begin
      res.lod_minor = krl_lod_t'(hi);
      res.axis_u = '0;
      res.axis_v = '0;
    end else begin
      if (res.status == KrlStOk) begin
        res.axis_u = hit.axis_u;
        res.axis_v = hit.axis_v;
      end else begin
        res.axis_u = AxisOne;
        res.axis_v = '0;
      end
      if (res.status == KrlStOk && !hit.cone.w_zero) begin
        nd = real'(r.nd_clamp) / LodScale;
        if (!hit.cone.cd_zero) begin
          x = log_real(hit.cone.log_cd) - log_real(hit.cone.log_cc) / 2.0 -
              log_real(hit.cone.log_dd) / 2.0;
          if (x > nd) nd = x;
        end
        x = log_real(hit.cone.log_w) - nd + log_real(hit.log_auv) / 2.0 - log_real(
            hit.cone.log_cc) / 4.0 + log_real(hit.log_wh) / 2.0 + real'(r.lod_bias) / LodScale;
        minor_nd = nd > -4.0 ? nd : -4.0;
        if (nd < -4.0) begin
          cov[CovMinorLimited]++;
          if (hit.cone.cd_zero || nd == real'(r.nd_clamp) / LodScale) cov[CovMinorAtNdClamp]++;
        end
        res.lod_minor = krl_lod_t'(finish_lod(x + minor_nd, r, 1'b1));
      end else begin
        res.lod_minor = res.lod;
      end
    end
    if (!status_is_error(res.status) && hit.info.secondary) res.gamma_out = hit.gamma_out;
    return res;
  endfunction

  function automatic krl_result_t model(krl_attr_out_t hit, krl_lod_regs_t r);
    krl_result_t res;
    krl_status_e status;
    real nd;
    real x;
    real rounded;
    int lod;
    int lo;
    int hi;
    lo = int'(r.lod_min);
    hi = int'(r.lod_max);
    if (hit.info.status[StatusW-1]) status = hit.info.status;
    else if (hit.info.fetch_err) status = KrlStErrFetch;
    else if (hit.info.desc_err) status = KrlStErrDesc;
    else if (hit.record_err) status = KrlStErrRecord;
    else if (hit.cone.cc_zero) status = KrlStWorldDegen;
    else if (hit.auv_zero) status = KrlStUvDegen;
    else status = KrlStOk;

    res = '0;
    res.status = status;
    if (status[StatusW-1]) begin
      lod = hi;
    end else if (status == KrlStWorldDegen) begin
      lod = hi;
    end else if (status == KrlStUvDegen || hit.cone.w_zero) begin
      lod = (lo < hi) ? lo : hi;
      if (status == KrlStOk) cov[CovWZero]++;
    end else begin
      nd = real'(r.nd_clamp) / LodScale;
      if (!hit.cone.cd_zero) begin
        x = log_real(hit.cone.log_cd) - log_real(hit.cone.log_cc) / 2.0 -
            log_real(hit.cone.log_dd) / 2.0;
        if (x > nd) nd = x;
        else cov[CovNdClamped]++;
      end else begin
        cov[CovCdZero]++;
      end
      x = log_real(hit.cone.log_w) - nd + log_real(hit.log_auv) / 2.0 - log_real(hit.cone.log_cc) /
          4.0 + log_real(hit.log_wh) / 2.0 + real'(r.lod_bias) / LodScale;
      if (x * LodScale - $floor(x * LodScale) == 0.5) cov[CovHalfTie]++;
      rounded = $floor(x * LodScale + 0.5);
      if (rounded < real'(LodLowest)) begin
        lod = LodLowest;
        cov[CovSaturated]++;
      end else if (rounded > real'(LodHighest)) begin
        lod = LodHighest;
        cov[CovSaturated]++;
      end else begin
        lod = int'(rounded);
      end
      if (lo > hi) cov[CovMinAboveMax]++;
      if (lod < lo) cov[CovBelowMin]++;
      else if (lod > hi) cov[CovAboveMax]++;
      else cov[CovRaw]++;
      lod = clamp_lod(lod, r);
    end
    res.lod = krl_lod_t'(lod);
    res.lod_minor = krl_lod_t'(lod);
    if (!status[StatusW-1] && hit.info.secondary) begin
      res.w_out = hit.cone.w_hit;
      res.gamma_out = hit.info.gamma;
      cov[CovSecondary]++;
    end
    return res;
  endfunction

  // Random log values, mostly in a range that keeps λ near the clamps, and now and then near
  // the ends of s10.20 or across the logs of an xf hit (within +/-2^9)
  function automatic krl_log_t random_log();
    int unsigned pick;
    pick = $urandom_range(19, 0);
    if (pick == 0) return LogMin;
    if (pick == 1) return LogMax;
    if (pick == 2) begin
      return one_in(2) ? LogMin + krl_log_t'($urandom_range(2 ** LogFracW, 0)) :
          LogMax - krl_log_t'($urandom_range(2 ** LogFracW, 0));
    end
    if (pick < 5) return krl_log_t'($urandom());
    if (pick < 7) return krl_log_t'($signed($urandom_range(2 ** 30, 0)) - 2 ** 29);
    if (pick < 9) return krl_log_t'($signed($urandom_range(2 ** 27, 0)) - 2 ** 26);
    return krl_log_t'($signed($urandom_range(2 ** 26, 0)) - 2 ** 25);
  endfunction

  function automatic krl_lod_t random_lod();
    int unsigned pick;
    pick = $urandom_range(9, 0);
    if (pick == 0) return krl_lod_t'($urandom());
    if (pick == 1) return krl_lod_t'(LodHighest);
    if (pick == 2) return krl_lod_t'(LodLowest);
    return krl_lod_t'($signed($urandom_range(2 ** 13, 0)) - 2 ** 12);
  endfunction

  function automatic logic one_in(int unsigned n);
    return $urandom_range(n - 1, 0) == 0;
  endfunction

  function automatic krl_attr_out_t random_hit();
    krl_attr_out_t hit;
    krl_status_e   statuses[9];
    statuses = '{
        KrlStOk,
        KrlStWorldDegen,
        KrlStUvDegen,
        KrlStErrNan,
        KrlStErrInf,
        KrlStErrZeroDir,
        KrlStErrFetch,
        KrlStErrDesc,
        KrlStErrRecord
    };
    hit = '0;
    hit.info.tag = TagMaxW'($urandom());
    hit.info.secondary = one_in(2);
    hit.info.status = one_in(4) ? statuses[$urandom_range(8, 0)] : KrlStOk;
    hit.info.fetch_err = one_in(16);
    hit.info.desc_err = one_in(16);
    hit.record_err = one_in(16);
    hit.cone.cc_zero = one_in(16);
    hit.auv_zero = one_in(16);
    hit.cone.w_zero = one_in(16);
    hit.cone.cd_zero = one_in(16);
    hit.cone.w_hit = $urandom();
    hit.info.gamma = $urandom();
    hit.cone.log_w = random_log();
    hit.cone.log_cd = random_log();
    hit.cone.log_cc = random_log();
    hit.cone.log_dd = random_log();
    hit.log_auv = random_log();
    hit.log_wh = random_log();
    hit.gamma_out = $urandom();
    hit.axis_u = 16'($urandom());
    hit.axis_v = 16'($urandom());
    // Some sums land exactly on a rounding half
    if (one_in(8)) begin
      hit.cone.log_w[LogFracW-LodFracW-1:0] = '0;
      hit.cone.log_cd[LogFracW-LodFracW-1:0] = '0;
      hit.cone.log_cc[LogFracW-LodFracW+1:0] = '0;
      hit.cone.log_dd[LogFracW-LodFracW:0] = '0;
      hit.log_auv[LogFracW-LodFracW:0] = '0;
      hit.log_wh[LogFracW-LodFracW:0] = 1 << (LogFracW - LodFracW);
    end
    return hit;
  endfunction

  function automatic krl_lod_regs_t random_regs();
    krl_lod_regs_t r;
    r.lod_bias = random_lod();
    r.lod_min  = random_lod();
    r.lod_max  = random_lod();
    r.nd_clamp = random_lod();
    if (one_in(4) && r.lod_min > r.lod_max) begin
      r.lod_min = r.lod_max - krl_lod_t'($urandom_range(LodFracW * 4, 0));
    end
    return r;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // Check the output due this cycle, then drive the next input
  // The late fields on the input belong to the hit of two cycles before, and are
  // random when there was none.
  task automatic step(logic valid, krl_attr_out_t hit);
    int unsigned slot;
    int unsigned old_slot;
    int unsigned late_slot;
    expect_t e;
    krl_attr_out_t late;
    @(negedge clk);
    slot = cycle % HistDepth;
    late_slot = cycle % LateDelay;
    old_slot = (cycle + HistDepth - Latency) % HistDepth;
    e = hist[old_slot];
    if (feat_valid !== e.valid) begin
      fail($sformatf("feature build out_valid %b, expected %b", feat_valid, e.valid));
    end else if (e.valid) begin
      if (feat_tag !== e.tag) fail("feature build tag");
      if (feat_out !== e.feat) begin
        fail($sformatf(
             "feature build: status %0h lod %0d minor %0d axis %h %h g %h, expected %0h %0d %0d %h %h %h",
             feat_out.status,
             int'(feat_out.lod),
             int'(feat_out.lod_minor),
             feat_out.axis_u,
             feat_out.axis_v,
             feat_out.gamma_out,
             e.feat.status,
             int'(e.feat.lod),
             int'(e.feat.lod_minor),
             e.feat.axis_u,
             e.feat.axis_v,
             e.feat.gamma_out
             ));
      end
    end
    if (out_valid !== e.valid) begin
      fail($sformatf("out_valid %b, expected %b", out_valid, e.valid));
    end else if (e.valid) begin
      checked++;
      if (out_tag !== e.tag) fail($sformatf("tag %h, expected %h", out_tag, e.tag));
      if (out !== e.result) begin
        fail($sformatf(
             "status %0h lod %0d minor %0d w %h g %h, expected status %0h lod %0d minor %0d w %h g %h",
             out.status,
             int'(out.lod),
             int'(out.lod_minor),
             out.w_out,
             out.gamma_out,
             e.result.status,
             int'(e.result.lod),
             int'(e.result.lod_minor),
             e.result.w_out,
             e.result.gamma_out
             ));
      end
    end
    // Registers change every cycle, and the model takes the values seen on entry
    regs = random_regs();
    in_valid = valid;
    late = late_hist[late_slot];
    in = hit;
    in.gamma_out = late.gamma_out;
    in.axis_u = late.axis_u;
    in.axis_v = late.axis_v;
    late_hist[late_slot] = valid ? hit : random_hit();
    e.valid = valid;
    e.tag = hit.info.tag[TagW-1:0];
    e.result = '0;
    e.feat = '0;
    if (valid) begin
      e.result = model(hit, regs);
      e.feat   = model_feat(hit, regs);
      status_seen[int'(e.result.status)]++;
    end
    hist[slot] = e;
    cycle++;
  endtask

  task automatic clear_history();
    for (int unsigned k = 0; k < HistDepth; k++) begin
      hist[k] = '{valid: 1'b0, tag: '0, result: '0, feat: '0};
    end
  endtask

  task automatic random_traffic(int unsigned hits);
    for (int unsigned n = 0; n < hits; n++) begin
      step(1'b1, random_hit());
      repeat ($urandom_range(1, 0) == 0 ? 1 : $urandom_range(4, 1)) step(1'b0, '0);
    end
  endtask

  // Reset in mid-traffic, then a hit in the first cycle after it
  task automatic reset_under_traffic();
    random_traffic(3);
    step(1'b1, random_hit());
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    clear_history();
    repeat (3) @(negedge clk);
    if (out_valid !== 1'b0 || feat_valid !== 1'b0) fail("out_valid in reset");
    rst_n = 1'b1;
    random_traffic(20);
  endtask

  initial begin
    in_valid = 1'b0;
    in = '0;
    regs = random_regs();
    clear_history();
    foreach (late_hist[k]) late_hist[k] = random_hit();
    for (int k = 0; k < 16; k++) status_seen[k] = 0;
    for (int k = 0; k < NumCov; k++) cov[k] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // A hit in the first cycle after reset
    random_traffic(NumHits / 2);
    reset_under_traffic();
    random_traffic(NumHits / 2);
    repeat (Latency + 1) step(1'b0, '0);

    $display("%0d hits checked", checked);
    for (int k = 0; k < 16; k++) begin
      if (status_seen[k] != 0) $display("  status %h: %0d", k, status_seen[k]);
    end
    for (int k = 0; k < NumCov; k++) begin
      $display("  %s: %0d", cov_e'(k), cov[k]);
      if (cov[k] == 0) fail($sformatf("case %s never seen", cov_e'(k)));
    end
    foreach (status_seen[k]) begin
      if (k inside {[0 : 2], [8 : 13]} && status_seen[k] == 0)
        fail($sformatf("status %h never seen", k));
    end
    if (errors == 0) begin
      $display("PASS tb_krl_cone_update");
    end else begin
      $display("FAIL tb_krl_cone_update: %0d errors", errors);
    end
    $finish;
  end

endmodule
