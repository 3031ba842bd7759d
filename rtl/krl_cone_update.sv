// Cone update: status, λ and the outgoing cone of a finished hit
//
// We sum the log terms with two extra fraction bits, so the halves and the
// quarter stay exact, and round only once at the end. The n·d clamp is applied
// by forming both differences and keeping the smaller one. The registers are
// sampled once, when the hit enters, so every hit sees one consistent set. The
// minor-axis level of the anisotropic build follows the same steps beside λ.
// gamma_out and the axis of in_i come two cycles after the other fields and go
// straight into the last stage.
module krl_cone_update
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    parameter type in_t = krl_attr_out_t,
    parameter type out_t = krl_result_t,
    parameter type regs_t = krl_lod_regs_t,
    localparam int unsigned TagW = tag_w(Cfg)
) (
    input  logic             clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             in_valid_i,
    input  in_t              in_i,
    input  regs_t            regs_i,
    output logic             out_valid_o,
    output logic  [TagW-1:0] out_tag_o,
    output out_t             out_o
);

  localparam int unsigned Latency = 3;

  // Sums carry two fraction bits below s10.20 and stay within +/-2,500, far inside +/-2^13
  localparam int unsigned ExtraFracW = 2;
  localparam int unsigned SumFracW = LogFracW + ExtraFracW;
  localparam int unsigned SumW = LogW + 5;
  localparam int unsigned LodShift = SumFracW - LodFracW;

  typedef logic signed [SumW-1:0] sum_t;

  localparam sum_t RoundHalf = sum_t'(1) <<< (LodShift - 1);
  localparam krl_lod_t LodLowest = {1'b1, {(LodW - 1) {1'b0}}};
  localparam krl_lod_t LodHighest = {1'b0, {(LodW - 1) {1'b1}}};
  localparam sum_t LodLowestWide = sum_t'(LodLowest);
  localparam sum_t LodHighestWide = sum_t'(LodHighest);
  // Anisotropy limit (16:1) and axis format (s1.14)
  localparam int MinorDropLevels = 4;
  localparam int unsigned AxisFracW = 14;
  localparam sum_t MinorLimit = sum_t'(MinorDropLevels) <<< SumFracW;
  localparam logic [AxisW-1:0] AxisOne = AxisW'(1) << AxisFracW;

  // Log terms at the sum scale
  function automatic sum_t widen_log(krl_log_t value, int unsigned shift);
    return sum_t'(value) <<< shift;
  endfunction

  function automatic sum_t widen_lod(krl_lod_t value);
    return sum_t'(value) <<< LodShift;
  endfunction

  // Status, first match wins
  krl_status_e status;

  always_comb begin
    if (status_is_error(in_i.info.status)) begin
      status = in_i.info.status;
    end else if (in_i.info.fetch_err) begin
      status = KrlStErrFetch;
    end else if (in_i.info.desc_err) begin
      status = KrlStErrDesc;
    end else if (in_i.record_err) begin
      status = KrlStErrRecord;
    end else if (in_i.cone.cc_zero) begin
      status = KrlStWorldDegen;
    end else if (in_i.auv_zero) begin
      status = KrlStUvDegen;
    end else begin
      status = KrlStOk;
    end
  end

  // Stage 1: n·d term and the other log terms
  // Every term is scaled to the sum format, so log_cc/4 is log_cc itself.
  sum_t w_term;
  sum_t cd_term;
  sum_t cc_half;
  sum_t cc_quarter;
  sum_t dd_half;
  sum_t auv_half;
  sum_t wh_half;
  sum_t bias_term;
  sum_t nd_raw;
  sum_t rest;
  logic force_high;
  logic force_low;
  logic pass_cone;

  assign w_term = widen_log(in_i.cone.log_w, ExtraFracW);
  assign cd_term = widen_log(in_i.cone.log_cd, ExtraFracW);
  assign cc_half = widen_log(in_i.cone.log_cc, ExtraFracW - 1);
  assign cc_quarter = widen_log(in_i.cone.log_cc, ExtraFracW - 2);
  assign dd_half = widen_log(in_i.cone.log_dd, ExtraFracW - 1);
  assign auv_half = widen_log(in_i.log_auv, ExtraFracW - 1);
  assign wh_half = widen_log(in_i.log_wh, ExtraFracW - 1);
  assign bias_term = widen_lod(regs_i.lod_bias);

  assign nd_raw = cd_term - cc_half - dd_half;
  assign rest = w_term + auv_half - cc_quarter + wh_half + bias_term + RoundHalf;

  // World-degenerate and error hits take lod_max, UV-degenerate hits and w_hit = 0 the low clamp
  assign force_high = status_is_error(status) || status == KrlStWorldDegen;
  assign force_low = status == KrlStUvDegen || (status == KrlStOk && in_i.cone.w_zero);
  assign pass_cone = !status_is_error(status) && in_i.info.secondary;

  logic                   s1_valid_q;
  logic        [TagW-1:0] s1_tag_q;
  krl_status_e            s1_status_q;
  logic                   s1_force_high_q;
  logic                   s1_force_low_q;
  logic                   s1_cd_zero_q;
  sum_t                   s1_nd_raw_q;
  sum_t                   s1_rest_q;
  krl_lod_t               s1_nd_clamp_q;
  krl_lod_t               s1_lod_min_q;
  krl_lod_t               s1_lod_max_q;
  logic                   s1_pass_cone_q;
  fp32_t                  s1_w_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_tag_q        <= in_i.info.tag[TagW-1:0];
      s1_status_q     <= status;
      s1_force_high_q <= force_high;
      s1_force_low_q  <= force_low;
      s1_cd_zero_q    <= in_i.cone.cd_zero;
      s1_nd_raw_q     <= nd_raw;
      s1_rest_q       <= rest;
      s1_nd_clamp_q   <= regs_i.nd_clamp;
      s1_lod_min_q    <= regs_i.lod_min;
      s1_lod_max_q    <= regs_i.lod_max;
      s1_pass_cone_q  <= pass_cone;
      s1_w_out_q      <= pass_cone ? in_i.cone.w_hit : '0;
    end
  end

  // Stage 2: clamp n·d and subtract
  // The compare runs beside both subtractions to keep one adder on the path.
  sum_t nd_clamp_wide;
  sum_t x_raw;
  sum_t x_clamped;
  logic use_clamp;

  assign nd_clamp_wide = widen_lod(s1_nd_clamp_q);
  assign x_raw = s1_rest_q - s1_nd_raw_q;
  assign x_clamped = s1_rest_q - nd_clamp_wide;
  assign use_clamp = s1_cd_zero_q || s1_nd_raw_q < nd_clamp_wide;

  logic                   s2_valid_q;
  logic        [TagW-1:0] s2_tag_q;
  krl_status_e            s2_status_q;
  logic                   s2_force_high_q;
  logic                   s2_force_low_q;
  sum_t                   s2_x_q;
  krl_lod_t               s2_lod_min_q;
  krl_lod_t               s2_lod_max_q;
  logic                   s2_pass_cone_q;
  fp32_t                  s2_w_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_tag_q        <= s1_tag_q;
      s2_status_q     <= s1_status_q;
      s2_force_high_q <= s1_force_high_q;
      s2_force_low_q  <= s1_force_low_q;
      s2_x_q          <= use_clamp ? x_clamped : x_raw;
      s2_lod_min_q    <= s1_lod_min_q;
      s2_lod_max_q    <= s1_lod_max_q;
      s2_pass_cone_q  <= s1_pass_cone_q;
      s2_w_out_q      <= s1_w_out_q;
    end
  end

  // Stage 3: round, saturate and clamp
  sum_t     x_rounded;
  krl_lod_t lod_saturated;
  krl_lod_t lod_low;
  krl_lod_t lod_clamped;
  krl_lod_t lod;
  out_t     out_d;

  assign x_rounded = s2_x_q >>> LodShift;

  always_comb begin
    if (x_rounded < LodLowestWide) begin
      lod_saturated = LodLowest;
    end else if (x_rounded > LodHighestWide) begin
      lod_saturated = LodHighest;
    end else begin
      lod_saturated = krl_lod_t'(x_rounded);
    end
  end

  assign lod_low = (s2_lod_min_q > s2_lod_max_q) ? s2_lod_max_q : s2_lod_min_q;

  always_comb begin
    if (lod_saturated > s2_lod_max_q) begin
      lod_clamped = s2_lod_max_q;
    end else if (lod_saturated < s2_lod_min_q) begin
      lod_clamped = lod_low;
    end else begin
      lod_clamped = lod_saturated;
    end
  end

  always_comb begin
    if (s2_force_high_q) begin
      lod = s2_lod_max_q;
    end else if (s2_force_low_q) begin
      lod = lod_low;
    end else begin
      lod = lod_clamped;
    end
  end

  // Minor axis: x + max(nd, -4) is the sum without the n·d term unless nd is below -4
  krl_lod_t lod_minor;
  logic [AxisW-1:0] axis_u, axis_v;

  if (Cfg.en_aniso) begin : g_aniso
    sum_t minor_raw, minor_clamped, s2_minor_q;

    assign minor_raw = (s1_nd_raw_q < -MinorLimit) ? x_raw - MinorLimit : s1_rest_q;
    assign minor_clamped = (nd_clamp_wide < -MinorLimit) ? x_clamped - MinorLimit : s1_rest_q;

    always_ff @(posedge clk_i) begin
      if (s1_valid_q) begin
        s2_minor_q <= use_clamp ? minor_clamped : minor_raw;
      end
    end

    // Round, saturate and clamp exactly as λ
    sum_t minor_rounded;
    krl_lod_t minor_saturated, minor_clamped_lod;

    assign minor_rounded = s2_minor_q >>> LodShift;

    always_comb begin
      if (minor_rounded < LodLowestWide) begin
        minor_saturated = LodLowest;
      end else if (minor_rounded > LodHighestWide) begin
        minor_saturated = LodHighest;
      end else begin
        minor_saturated = krl_lod_t'(minor_rounded);
      end
      if (minor_saturated > s2_lod_max_q) begin
        minor_clamped_lod = s2_lod_max_q;
      end else if (minor_saturated < s2_lod_min_q) begin
        minor_clamped_lod = lod_low;
      end else begin
        minor_clamped_lod = minor_saturated;
      end
    end

    // Degenerate footprints have no shape, and errors carry no axis.
    always_comb begin
      if (s2_force_high_q) begin
        lod_minor = s2_lod_max_q;
      end else if (s2_force_low_q) begin
        lod_minor = lod_low;
      end else begin
        lod_minor = minor_clamped_lod;
      end
      if (status_is_error(s2_status_q)) begin
        axis_u = '0;
        axis_v = '0;
      end else if (s2_status_q != KrlStOk) begin
        axis_u = AxisOne;
        axis_v = '0;
      end else begin
        axis_u = in_i.axis_u;
        axis_v = in_i.axis_v;
      end
    end
  end else begin : g_no_aniso
    logic unused_axis;
    assign lod_minor = lod;
    assign axis_u = '0;
    assign axis_v = '0;
    assign unused_axis = ^{in_i.axis_u, in_i.axis_v};
  end

  // gamma_out from the curvature term, or the hit's own gamma carried along
  fp32_t gamma_out;

  if (Cfg.en_curvature) begin : g_curv
    logic unused_gamma;
    assign gamma_out = in_i.gamma_out;
    assign unused_gamma = ^in_i.info.gamma;
  end else begin : g_no_curv
    fp32_t s1_gamma_q, s2_gamma_q;
    logic unused_gamma;

    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        s1_gamma_q <= in_i.info.gamma;
      end
      if (s1_valid_q) begin
        s2_gamma_q <= s1_gamma_q;
      end
    end

    assign gamma_out = s2_gamma_q;
    assign unused_gamma = ^in_i.gamma_out;
  end

  always_comb begin
    out_d           = '0;
    out_d.status    = s2_status_q;
    out_d.lod       = lod;
    out_d.lod_minor = lod_minor;
    out_d.axis_u    = axis_u;
    out_d.axis_v    = axis_v;
    out_d.w_out     = s2_w_out_q;
    out_d.gamma_out = s2_pass_cone_q ? gamma_out : '0;
  end

  logic            out_valid_q;
  logic [TagW-1:0] out_tag_q;
  out_t            out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      out_tag_q <= s2_tag_q;
      out_q     <= out_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_tag_o   = out_tag_q;
  assign out_o       = out_q;

  // Assertions
`ifndef SYNTHESIS
  in_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |=> !in_valid_i);
  fixed_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency out_valid_o);
  no_spurious_out_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(
      in_valid_i, Latency
  ));
  minor_within_ratio_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> int'(out_o.lod_minor) >= int'(out_o.lod) - MinorDropLevels * (1 << LodFracW));
  lod_in_clamps_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_o.lod <= $past(
      regs_i.lod_max, Latency
  ));
`endif

endmodule
