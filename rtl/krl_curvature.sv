// Curvature spread term of the attribute phase
//
// We decode the three octahedral normals to integer vectors m_k, ask the SFU for
// s_k = rsqrt(m_k.m_k) and refine each s_k by one Newton step r_k = 1 - m_k.m_k s_k^2,
// so that s_k (1 + r_k / 2) is good to about 2^-40. With Dj = (mj - m0).qj and
// Cj = m0.qj the normal differences enter as N = sj Dj + sj Cj - s0 Cj, rounded once,
// and the factor F = 2 w_hit / D joins late, in one sum of gamma, F N and the Newton
// corrections (rj / 2)(F sj Cj) - (r0 / 2)(F s0 Cj). This stays accurate relative to
// the difference even for nearly equal normals. Every value after the decode is in xf,
// so F takes its whole range into the last sum unscaled. The sign of
// s0 (m0.d) + s1 (m1.d) + s2 (m2.d) sets the signs of the last sum.
module krl_curvature
  import krl_pkg::*;
#(
    parameter type sfu_req_t = krl_sfu_req_t,
    parameter type sfu_rsp_t = krl_sfu_rsp_t,
    parameter int unsigned Latency = 27,
    parameter int unsigned QdirCycle = 3,
    parameter int unsigned FCycle = 16,
    localparam int unsigned NumAxes = 3,
    localparam int unsigned NumVerts = 3,
    localparam int unsigned Lanes = 2
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic phase_i,

    input logic                             in_valid_i,
    input logic  [NumVerts-1:0][2*OctW-1:0] nrm_i,
    input xf_t   [ NumAxes-1:0]             q1_i,
    input xf_t   [ NumAxes-1:0]             q2_i,
    input fp32_t [ NumAxes-1:0]             dir_i,
    input fp32_t                            gamma_i,
    input xf_t                              f_i,

    output sfu_req_t [Lanes-1:0] sfu_req_o,
    input  sfu_rsp_t [Lanes-1:0] sfu_rsp_i,

    output fp32_t gamma_out_o
);

  localparam int unsigned MagW = OctW - 1;
  localparam int unsigned MagCountW = $clog2(MagW + 1);
  localparam int unsigned DiffW = OctW + 1;
  localparam int unsigned DiffMagW = OctW;
  localparam int unsigned DiffCountW = $clog2(DiffMagW + 1);
  localparam int unsigned SquareW = 2 * MagW;
  localparam int unsigned NormW = SquareW;
  localparam int unsigned NormLowW = NormW - XfFracW - 1;
  localparam int unsigned RootW = SfuMantW;
  localparam int unsigned RootSqW = 2 * RootW;
  localparam int unsigned RootLowW = RootSqW - XfFracW - 1;
  localparam int unsigned ExpCalcW = SfuExpW + 2;
  localparam int unsigned DotTerms = NumAxes;
  localparam int unsigned NewtonTerms = 5;
  localparam int unsigned MainTerms = 6;
  localparam int unsigned SumTerms = 6;
  localparam int unsigned NumDots = 4;
  localparam int unsigned LaneA = 0;
  localparam int unsigned LaneB = 1;

  // Schedule in cycles after the hit is presented
  localparam int unsigned DecodeLat = 2;
  localparam int unsigned SopLat = 6;
  localparam int unsigned MulLat = 3;
  localparam int unsigned ConvCycle = DecodeLat;
  localparam int unsigned QDotCycle = ConvCycle + 1;
  localparam int unsigned PackCycle = ConvCycle + 2;
  localparam int unsigned RsqrtCycle = PackCycle + 1;
  localparam int unsigned Root0Cycle = RsqrtCycle + SfuLat;
  localparam int unsigned Root12Cycle = Root0Cycle + 1;
  localparam int unsigned Newton0Cycle = Root0Cycle + 2;
  localparam int unsigned MainCycle = Root12Cycle + SopLat;
  localparam int unsigned FacingCycle = Root12Cycle + SopLat;
  localparam int unsigned ScaledCycle = Root0Cycle + SopLat;
  localparam int unsigned WeightedCycle = ScaledCycle + MulLat;
  localparam int unsigned SumCycle = WeightedCycle + 2;
  localparam int unsigned Stages = SumCycle + SopLat;

  // The instance states the cycles that its schedule expects.
  if (Latency != Stages) begin : g_bad_latency
    $error("krl_curvature has a fixed latency of 27 cycles");
  end

  // q and d come for the first dots and F for the first products with F. Each is
  // there for one cycle and held for the next.
  if (QdirCycle != QDotCycle || FCycle != ScaledCycle) begin : g_bad_input
    $error("krl_curvature takes q and d in cycle 3 and F in cycle 16");
  end

  localparam int unsigned GammaSumSlot = slot_for(0, SumCycle);
  localparam int unsigned GammaOutSlot = slot_for(0, Latency);
  localparam int unsigned LengthSlot = slot_for(PackCycle + 1, Newton0Cycle + 1);
  localparam int unsigned FSlot = slot_for(FCycle, SumCycle);
  localparam int unsigned MainSlot = slot_for(MainCycle, SumCycle);
  localparam int unsigned FacingSlot = slot_for(FacingCycle, SumCycle);

  typedef logic signed [ExpCalcW-1:0] exp_calc_t;

  typedef struct packed {
    xf_t [NumAxes-1:0]   q1;
    xf_t [NumAxes-1:0]   q2;
    fp32_t [NumAxes-1:0] dir;
  } early_t;

  typedef struct packed {
    fp32_t gamma;
    logic  equal;
  } late_t;

  typedef struct packed {
    xf_t hi;
    xf_t lo;
  } split_t;

  // Integer to xf, for values whose leading one is known to lie within Width bits
  function automatic xf_t int_to_xf(logic [31:0] value, int unsigned count, exp_calc_t weight);
    logic [XfFracW-1:0] fraction;
    logic [ XfExpW-1:0] exponent;
    if (value == '0) begin
      return '0;
    end
    fraction = XfFracW'((value << (32 - 1 - count)) >> (32 - 1 - XfFracW));
    exponent = XfExpW'(weight + exp_calc_t'(count) + exp_calc_t'(XfBias));
    return {1'b0, exponent, fraction};
  endfunction

  typedef xf_t [NumAxes-1:0] xf_vec_t;

  function automatic xf_vec_t dir_to_xf(fp32_t [NumAxes-1:0] dir);
    xf_vec_t result;
    for (int k = 0; k < NumAxes; k++) begin
      result[k] = xf_from_flushed(dir[k]);
    end
    return result;
  endfunction

  function automatic int unsigned lead_index(logic [31:0] value);
    int unsigned index;
    index = 0;
    for (int i = 0; i < 32; i++) begin
      if (value[i]) begin
        index = i;
      end
    end
    return index;
  endfunction

  logic [Latency:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], in_valid_i};
    end
  end

  // Context lines
  early_t early_q, early;
  late_t [GammaOutSlot:0] late_q;
  late_t late_in;

  // Equal encodings give gamma exactly, whatever the rounding of the sum.
  assign late_in.gamma = gamma_i;
  assign late_in.equal = nrm_i[0] == nrm_i[1] && nrm_i[0] == nrm_i[2];

  always_ff @(posedge clk_i) begin
    if (phase_i) begin
      late_q <= {late_q[GammaOutSlot-1:0], late_in};
    end
  end

  // q and d are held for the second dots
  always_ff @(posedge clk_i) begin
    if (!phase_i) begin
      early_q <= early_t'{q1: q1_i, q2: q2_i, dir: dir_i};
    end
  end

  assign early = phase_i ? early_q : early_t'{q1: q1_i, q2: q2_i, dir: dir_i};

  // Decode
  logic [NumVerts-1:0][NumAxes-1:0] sign;
  logic [NumVerts-1:0][NumAxes-1:0][MagW-1:0] mag;

  for (genvar k = 0; k < NumVerts; k++) begin : g_decode
    krl_oct_decode u_decode (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(in_valid_i),
        .enc_i  (nrm_i[k]),
        .sign_o (sign[k]),
        .mag_o  (mag[k])
    );
  end

  // Components to xf, the squares of the length, and the exact differences mj - m0
  xf_t [NumVerts-1:0][NumAxes-1:0] m_xf_q;
  logic [NumVerts-1:0][NumAxes-1:0][SquareW-1:0] square_q;
  logic signed [1:0][NumAxes-1:0][DiffW-1:0] diff_q;

  for (genvar k = 0; k < NumVerts; k++) begin : g_conv
    for (genvar j = 0; j < NumAxes; j++) begin : g_axis
      logic [MagCountW-1:0] zeros;
      logic [MagW-2:0] shifted;
      logic [XfExpW-1:0] exponent;

      krl_fp_lzc #(
          .Width(MagW)
      ) u_lzc (
          .in_i   (mag[k][j]),
          .count_o(zeros)
      );

      assign shifted  = (MagW - 1)'(mag[k][j] << zeros);
      assign exponent = XfExpW'(XfBias + MagW - 1) - XfExpW'(zeros);

      always_ff @(posedge clk_i) begin
        if (mag[k][j] == '0) begin
          m_xf_q[k][j] <= '0;
        end else begin
          m_xf_q[k][j] <= {sign[k][j], exponent, shifted, {(XfFracW - MagW + 1) {1'b0}}};
        end
        square_q[k][j] <= mag[k][j] * mag[k][j];
      end
    end
  end

  function automatic logic signed [DiffW-1:0] signed_mag(logic sign_bit, logic [MagW-1:0] value);
    return sign_bit ? -DiffW'(value) : DiffW'(value);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int k = 1; k < NumVerts; k++) begin
      for (int j = 0; j < NumAxes; j++) begin
        diff_q[k-1][j] <= signed_mag(sign[k][j], mag[k][j]) - signed_mag(sign[0][j], mag[0][j]);
      end
    end
  end

  xf_t [1:0][NumAxes-1:0] diff_xf_q;

  for (genvar k = 0; k < 2; k++) begin : g_diff
    for (genvar j = 0; j < NumAxes; j++) begin : g_axis
      logic [  DiffMagW-1:0] magnitude;
      logic [DiffCountW-1:0] zeros;
      logic [  DiffMagW-2:0] shifted;
      logic [    XfExpW-1:0] exponent;

      assign magnitude = diff_q[k][j][DiffW-1] ? DiffMagW'(-diff_q[k][j]) : DiffMagW'(diff_q[k][j]);

      krl_fp_lzc #(
          .Width(DiffMagW)
      ) u_lzc (
          .in_i   (magnitude),
          .count_o(zeros)
      );

      assign shifted  = (DiffMagW - 1)'(magnitude << zeros);
      assign exponent = XfExpW'(XfBias + DiffMagW - 1) - XfExpW'(zeros);

      always_ff @(posedge clk_i) begin
        if (magnitude == '0) begin
          diff_xf_q[k][j] <= '0;
        end else begin
          diff_xf_q[k][j] <= {
            diff_q[k][j][DiffW-1], exponent, shifted, {(XfFracW - DiffMagW + 1) {1'b0}}
          };
        end
      end
    end
  end

  // m.m lies in [32767^2 / 3, 32767^2], so its leading one is bit 28 or 29. The
  // rsqrt operand keeps the top 24 bits, and the rest is kept for the Newton step.
  logic [NumVerts-1:0][NormW-1:0] length_q;
  split_t [NumVerts-1:0] length_xf_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumVerts; k++) begin
      length_q[k] <= NormW'(square_q[k][0]) + NormW'(square_q[k][1]) + NormW'(square_q[k][2]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumVerts; k++) begin
      if (length_q[k][NormW-1]) begin
        length_xf_q[k].hi <= {1'b0, XfExpW'(XfBias + NormW - 1), length_q[k][NormW-2-:XfFracW]};
        length_xf_q[k].lo <= int_to_xf(
            32'(length_q[k][NormLowW-1:0]), lead_index(32'(length_q[k][NormLowW-1:0])), '0
        );
      end else begin
        length_xf_q[k].hi <= {1'b0, XfExpW'(XfBias + NormW - 2), length_q[k][NormW-3-:XfFracW]};
        length_xf_q[k].lo <= int_to_xf(
            32'(length_q[k][NormLowW-2:0]), lead_index(32'(length_q[k][NormLowW-2:0])), '0
        );
      end
    end
  end

  split_t [LengthSlot:0][NumVerts-1:0] length_line_q;

  always_ff @(posedge clk_i) begin
    if (!phase_i) begin
      length_line_q <= {length_line_q[LengthSlot-1:0], length_xf_q};
    end
  end

  // Reciprocal lengths: s0 on lane A even, s1 on lane A odd, s2 on lane B odd
  always_comb begin
    sfu_req_o = '0;
    sfu_req_o[LaneA].valid = valid_q[RsqrtCycle] || valid_q[RsqrtCycle+1];
    sfu_req_o[LaneA].op = KrlSfuRsqrt;
    sfu_req_o[LaneA].operand = valid_q[RsqrtCycle] ? length_xf_q[0].hi : length_xf_q[1].hi;
    sfu_req_o[LaneB].valid = valid_q[RsqrtCycle+1];
    sfu_req_o[LaneB].op = KrlSfuRsqrt;
    sfu_req_o[LaneB].operand = length_xf_q[2].hi;
  end

  // The lengths are far inside the xf range, so the packing needs no checks.
  function automatic xf_t rsqrt_xf(logic signed [SfuExpW-1:0] exponent,
                                   logic [LogFracW-1:0] fraction);
    return {1'b0, XfExpW'(exponent + SfuExpW'(XfBias)), fraction, {(XfFracW - LogFracW) {1'b0}}};
  endfunction

  xf_t root_a, root_b;

  assign root_a = rsqrt_xf(sfu_rsp_i[LaneA].exp, sfu_rsp_i[LaneA].mant[LogFracW-1:0]);
  assign root_b = rsqrt_xf(sfu_rsp_i[LaneB].exp, sfu_rsp_i[LaneB].mant[LogFracW-1:0]);

  // s^2 exactly, as a high and a low xf part
  logic [RootSqW-1:0] root_sq_a_q, root_sq_b_q;
  exp_calc_t root_exp_a_q, root_exp_b_q;

  always_ff @(posedge clk_i) begin
    root_sq_a_q  <= sfu_rsp_i[LaneA].mant * sfu_rsp_i[LaneA].mant;
    root_sq_b_q  <= sfu_rsp_i[LaneB].mant * sfu_rsp_i[LaneB].mant;
    root_exp_a_q <= 2 * exp_calc_t'(sfu_rsp_i[LaneA].exp) - exp_calc_t'(2 * LogFracW);
    root_exp_b_q <= 2 * exp_calc_t'(sfu_rsp_i[LaneB].exp) - exp_calc_t'(2 * LogFracW);
  end

  function automatic split_t split_square(logic [RootSqW-1:0] square, exp_calc_t weight);
    split_t result;
    logic [31:0] low;
    if (square[RootSqW-1]) begin
      result.hi = {
        1'b0, XfExpW'(weight + exp_calc_t'(RootSqW - 1 + XfBias)), square[RootSqW-2-:XfFracW]
      };
      low = 32'(square[RootLowW-1:0]);
    end else begin
      result.hi = {
        1'b0, XfExpW'(weight + exp_calc_t'(RootSqW - 2 + XfBias)), square[RootSqW-3-:XfFracW]
      };
      low = 32'(square[RootLowW-2:0]);
    end
    result.lo = int_to_xf(low, lead_index(low), weight);
    return result;
  endfunction

  split_t root_sq_a_xf_q, root_sq_b_xf_q;

  always_ff @(posedge clk_i) begin
    root_sq_a_xf_q <= split_square(root_sq_a_q, root_exp_a_q);
    root_sq_b_xf_q <= split_square(root_sq_b_q, root_exp_b_q);
  end

  // Newton residuals r = 1 - (m.m) s^2, exact before one rounding: r0 odd, r1 and r2 even
  split_t newton_length_a, newton_length_b;
  xf_t residual_a, residual_b;

  assign newton_length_a = phase_i ? length_line_q[LengthSlot][0] : length_line_q[LengthSlot][1];
  assign newton_length_b = length_line_q[LengthSlot][2];

  krl_fp_sop #(
      .NumTerms(NewtonTerms),
      .Latency (SopLat)
  ) u_newton_a (
      .clk_i(clk_i),
      .a_i({XfOne, newton_length_a.hi, newton_length_a.hi, newton_length_a.lo, newton_length_a.lo}),
      .b_i({XfOne, root_sq_a_xf_q.hi, root_sq_a_xf_q.lo, root_sq_a_xf_q.hi, root_sq_a_xf_q.lo}),
      .neg_i(5'b01111),
      .res_o(residual_a),
      .res_lo_o(),
      .res_tail_o()
  );

  krl_fp_sop #(
      .NumTerms(NewtonTerms),
      .Latency (SopLat)
  ) u_newton_b (
      .clk_i(clk_i),
      .a_i({XfOne, newton_length_b.hi, newton_length_b.hi, newton_length_b.lo, newton_length_b.lo}),
      .b_i({XfOne, root_sq_b_xf_q.hi, root_sq_b_xf_q.lo, root_sq_b_xf_q.hi, root_sq_b_xf_q.lo}),
      .neg_i(5'b01111),
      .res_o(residual_b),
      .res_lo_o(),
      .res_tail_o()
  );

  // Dots: m0.q1, m0.q2, m0.d and m1.d on even cycles, (m1 - m0).q1, (m2 - m0).q2 and m2.d on odd
  xf_t [NumDots-1:0][DotTerms-1:0] dot_a, dot_b;
  xf_t [NumDots-1:0] dot_res;
  xf_t [NumDots-1:0] base_dot_q;
  xf_t [NumDots-1:0] diff_dot_q;
  xf_vec_t dir_xf;

  always_comb begin
    if (!phase_i) begin
      dot_a = {m_xf_q[1], m_xf_q[0], m_xf_q[0], m_xf_q[0]};
    end else begin
      dot_a = {{NumAxes{XfW'(0)}}, m_xf_q[2], diff_xf_q[1], diff_xf_q[0]};
    end
    dir_xf = dir_to_xf(early.dir);
    dot_b  = {dir_xf, dir_xf, early.q2, early.q1};
  end

  for (genvar i = 0; i < NumDots; i++) begin : g_dot
    krl_fp_sop #(
        .NumTerms(DotTerms),
        .Latency (SopLat)
    ) u_dot (
        .clk_i     (clk_i),
        .a_i       (dot_a[i]),
        .b_i       (dot_b[i]),
        .neg_i     ('0),
        .res_o     (dot_res[i]),
        .res_lo_o  (),
        .res_tail_o()
    );
  end

  always_ff @(posedge clk_i) begin
    if (!phase_i) begin
      base_dot_q <= dot_res;
    end else begin
      diff_dot_q <= dot_res;
    end
  end

  // Scaled dots s0 C1 and s0 C2 on odd cycles, s1 C1 and s2 C2 on even cycles
  xf_t root0_q;
  xf_t [1:0] scaled_res;

  always_ff @(posedge clk_i) begin
    if (valid_q[Root0Cycle]) begin
      root0_q <= root_a;
    end
  end

  for (genvar j = 0; j < 2; j++) begin : g_scaled
    krl_fp_mul #(
        .Latency(SopLat)
    ) u_scaled (
        .clk_i(clk_i),
        .a_i  (phase_i ? root_a : (j == 0 ? root_a : root_b)),
        .b_i  (base_dot_q[j]),
        .neg_i(1'b0),
        .res_o(scaled_res[j])
    );
  end

  // Facing test
  xf_t facing;

  krl_fp_sop #(
      .NumTerms(DotTerms),
      .Latency (SopLat)
  ) u_facing (
      .clk_i     (clk_i),
      .a_i       ({root_b, root_a, root0_q}),
      .b_i       ({diff_dot_q[2], base_dot_q[3], base_dot_q[2]}),
      .neg_i     ('0),
      .res_o     (facing),
      .res_lo_o  (),
      .res_tail_o()
  );

  // N = s1 D1 + s2 D2 + s1 C1 - s0 C1 + s2 C2 - s0 C2
  xf_t [MainTerms-1:0] main_a, main_b;
  xf_t main_sum;

  assign main_a = {root_a, root_b, root_a, root0_q, root_b, root0_q};
  assign main_b = {
    diff_dot_q[0], diff_dot_q[1], base_dot_q[0], base_dot_q[0], base_dot_q[1], base_dot_q[1]
  };

  krl_fp_sop #(
      .NumTerms(MainTerms),
      .Latency (SopLat)
  ) u_main (
      .clk_i     (clk_i),
      .a_i       (main_a),
      .b_i       (main_b),
      .neg_i     (6'b000101),
      .res_o     (main_sum),
      .res_lo_o  (),
      .res_tail_o()
  );

  // F times the scaled dots, F s0 Cj on odd cycles and F sj Cj on even cycles
  xf_t [FSlot:0] f_q;
  xf_t [1:0] weighted_res;

  always_ff @(posedge clk_i) begin
    if (phase_i) begin
      f_q <= {f_q[FSlot-1:0], f_i};
    end
  end

  for (genvar j = 0; j < 2; j++) begin : g_weighted
    krl_fp_mul #(
        .Latency(MulLat)
    ) u_weighted (
        .clk_i(clk_i),
        .a_i  (phase_i ? f_i : f_q[0]),
        .b_i  (scaled_res[j]),
        .neg_i(1'b0),
        .res_o(weighted_res[j])
    );
  end

  // Operand lines up to the final sum
  xf_t [MainSlot:0] main_q;
  logic [FacingSlot:0] facing_q;
  xf_t residual0_q;
  xf_t [NumVerts-1:0] residual_q;
  xf_t [1:0] weighted0_q, weighted_q;

  always_ff @(posedge clk_i) begin
    if (phase_i) begin
      residual0_q <= residual_a;
      weighted_q  <= weighted_res;
    end else begin
      main_q      <= {main_q[MainSlot-1:0], main_sum};
      facing_q    <= {facing_q[FacingSlot-1:0], !facing[XfW-1] && facing[XfMagW-1:0] != '0};
      residual_q  <= {residual_b, residual_a, residual0_q};
      weighted0_q <= weighted_res;
    end
  end

  // r / 2, exact for every nonzero residual the rsqrt error can leave
  function automatic xf_t half(xf_t value);
    if (value[XfMagW-1:XfFracW] <= XfExpW'(1)) begin
      return '0;
    end
    return {value[XfW-1], value[XfMagW-1:XfFracW] - 1'b1, value[XfFracW-1:0]};
  endfunction

  // gamma +/- (F N + (r1 / 2) F s1 C1 - (r0 / 2) F s0 C1 + (r2 / 2) F s2 C2 - (r0 / 2) F s0 C2)
  xf_t half0, half1, half2;
  xf_t [SumTerms-1:0] sum_a, sum_b;
  logic [SumTerms-1:0] sum_neg;
  xf_t sum;

  assign half0 = half(residual_q[0]);
  assign half1 = half(residual_q[1]);
  assign half2 = half(residual_q[2]);

  // weighted0_q holds {F s0 C2, F s0 C1}, weighted_q holds {F s2 C2, F s1 C1}
  assign sum_a = {
    xf_from_flushed(late_q[GammaSumSlot].gamma), f_q[FSlot], half1, half0, half2, half0
  };
  assign sum_b = {
    XfOne, main_q[MainSlot], weighted_q[0], weighted0_q[0], weighted_q[1], weighted0_q[1]
  };

  // Rays that meet the side the normals face see the surface with the opposite sign.
  assign sum_neg = facing_q[FacingSlot] ? 6'b011010 : 6'b000101;

  krl_fp_sop #(
      .NumTerms(SumTerms),
      .Latency (SopLat)
  ) u_sum (
      .clk_i     (clk_i),
      .a_i       (sum_a),
      .b_i       (sum_b),
      .neg_i     (sum_neg),
      .res_o     (sum),
      .res_lo_o  (),
      .res_tail_o()
  );

  late_t late_out;

  assign late_out = late_q[GammaOutSlot];

  // The sum is rounded to FP32 here, so it can overflow to an infinity or flush to a zero.
  always_comb begin
    if (late_out.equal || (sum[XfMagW-1:0] == '0 && late_out.gamma[Fp32W-2:0] == '0)) begin
      gamma_out_o = late_out.gamma;
    end else begin
      gamma_out_o = xf_to_fp32(sum);
    end
  end

  // Response fields that the curvature path does not read
  logic unused_rsp;
  always_comb begin
    unused_rsp = ^diff_dot_q[3];
    for (int l = 0; l < Lanes; l++) begin
      unused_rsp ^= ^{sfu_rsp_i[l].valid, sfu_rsp_i[l].is_zero, sfu_rsp_i[l].is_inf,
                      sfu_rsp_i[l].log2};
    end
  end

`ifndef SYNTHESIS
  rsqrt_due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[Root0Cycle] |-> sfu_rsp_i[LaneA].valid);
  rsqrt_pair_due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[Root12Cycle] |-> sfu_rsp_i[LaneA].valid && sfu_rsp_i[LaneB].valid);
  in_odd_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> phase_i);
`endif

endmodule
