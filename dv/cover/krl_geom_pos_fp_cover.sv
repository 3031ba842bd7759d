// Rounding cover of the FP32 operators of the position phase
//
// We instantiate one operator cover per operator and qualify it with the phase's valid at the
// cycle that presents the operands. The operators of the feature builds sit in generate blocks
// that other builds leave out, so this module reads every operator through an upward
// reference to krl_geom_pos and builds the feature covers under the same switches.
module krl_geom_pos_fp_cover
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    parameter int unsigned Latency = 26,
    parameter int unsigned CrossCycle = 7,
    parameter int unsigned WhitCycle = 2,
    parameter int unsigned DotCycle = 14,
    parameter int unsigned QCycle = 1,
    parameter int unsigned HalfDCycle = 7,
    parameter int unsigned FCycle = 18,
    parameter int unsigned SideCycle = 0,
    parameter int unsigned WeightCycle = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [Latency:1] valid_q
);

  localparam int unsigned NumAxes = 3;

  // cx on odd cycles and cy on even cycles
  krl_fp_sop_cover u_cross_xy_cover (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .operand_valid(valid_q[CrossCycle] || valid_q[CrossCycle+1]),
      .sign         (krl_geom_pos.u_cross_xy.u_sum.s5_sign_q),
      .exponent     (krl_geom_pos.u_cross_xy.u_sum.s5_exp_q),
      .mant         (krl_geom_pos.u_cross_xy.u_sum.mant),
      .guard        (krl_geom_pos.u_cross_xy.u_sum.guard),
      .sticky       (krl_geom_pos.u_cross_xy.u_sum.sticky),
      .zero         (krl_geom_pos.u_cross_xy.u_sum.s5_zero_q),
      .any_product  (|krl_geom_pos.u_cross_xy.u_sum.s2_nonzero_q),
      .result       (krl_geom_pos.u_cross_xy.u_sum.result)
  );

  // cz on odd cycles and w_hit on even cycles, each at its own cycle of the hit
  krl_fp_sop_cover u_cross_zw_cover (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .operand_valid(valid_q[CrossCycle] || valid_q[WhitCycle]),
      .sign         (krl_geom_pos.u_cross_zw.u_sum.s5_sign_q),
      .exponent     (krl_geom_pos.u_cross_zw.u_sum.s5_exp_q),
      .mant         (krl_geom_pos.u_cross_zw.u_sum.mant),
      .guard        (krl_geom_pos.u_cross_zw.u_sum.guard),
      .sticky       (krl_geom_pos.u_cross_zw.u_sum.sticky),
      .zero         (krl_geom_pos.u_cross_zw.u_sum.s5_zero_q),
      .any_product  (|krl_geom_pos.u_cross_zw.u_sum.s2_nonzero_q),
      .result       (krl_geom_pos.u_cross_zw.u_sum.result)
  );

  // c.d on even cycles and c.c on odd cycles
  krl_fp_sop_cover u_dot_cd_cover (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .operand_valid(valid_q[DotCycle] || valid_q[DotCycle+1]),
      .sign         (krl_geom_pos.u_dot_cd.u_sum.s5_sign_q),
      .exponent     (krl_geom_pos.u_dot_cd.u_sum.s5_exp_q),
      .mant         (krl_geom_pos.u_dot_cd.u_sum.mant),
      .guard        (krl_geom_pos.u_dot_cd.u_sum.guard),
      .sticky       (krl_geom_pos.u_dot_cd.u_sum.sticky),
      .zero         (krl_geom_pos.u_dot_cd.u_sum.s5_zero_q),
      .any_product  (|krl_geom_pos.u_dot_cd.u_sum.s2_nonzero_q),
      .result       (krl_geom_pos.u_dot_cd.u_sum.result)
  );

  // d.d on even cycles only, because the odd cycle sums zeros
  krl_fp_sop_cover u_dot_dd_cover (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .operand_valid(valid_q[DotCycle]),
      .sign         (krl_geom_pos.u_dot_dd.u_sum.s5_sign_q),
      .exponent     (krl_geom_pos.u_dot_dd.u_sum.s5_exp_q),
      .mant         (krl_geom_pos.u_dot_dd.u_sum.mant),
      .guard        (krl_geom_pos.u_dot_dd.u_sum.guard),
      .sticky       (krl_geom_pos.u_dot_dd.u_sum.sticky),
      .zero         (krl_geom_pos.u_dot_dd.u_sum.s5_zero_q),
      .any_product  (|krl_geom_pos.u_dot_dd.u_sum.s2_nonzero_q),
      .result       (krl_geom_pos.u_dot_dd.u_sum.result)
  );

  // Curvature terms
  if (Cfg.en_curvature) begin : g_curv
    // q1 on odd cycles and q2 on even cycles
    for (genvar k = 0; k < NumAxes; k++) begin : g_q
      krl_fp_sop_cover u_q_cover (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .operand_valid(valid_q[QCycle] || valid_q[QCycle+1]),
          .sign         (krl_geom_pos.g_curv.g_q[k].u_q.u_sum.s5_sign_q),
          .exponent     (krl_geom_pos.g_curv.g_q[k].u_q.u_sum.s5_exp_q),
          .mant         (krl_geom_pos.g_curv.g_q[k].u_q.u_sum.mant),
          .guard        (krl_geom_pos.g_curv.g_q[k].u_q.u_sum.guard),
          .sticky       (krl_geom_pos.g_curv.g_q[k].u_q.u_sum.sticky),
          .zero         (krl_geom_pos.g_curv.g_q[k].u_q.u_sum.s5_zero_q),
          .any_product  (|krl_geom_pos.g_curv.g_q[k].u_q.u_sum.s2_nonzero_q),
          .result       (krl_geom_pos.g_curv.g_q[k].u_q.u_sum.result)
      );
    end

    // The reciprocal lane takes D / 2 of the odd cycle only. The even cycle repeats it.
    krl_fp_sop_cover u_half_d_cover (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .operand_valid(valid_q[HalfDCycle]),
        .sign         (krl_geom_pos.g_curv.u_half_d.u_sum.s5_sign_q),
        .exponent     (krl_geom_pos.g_curv.u_half_d.u_sum.s5_exp_q),
        .mant         (krl_geom_pos.g_curv.u_half_d.u_sum.mant),
        .guard        (krl_geom_pos.g_curv.u_half_d.u_sum.guard),
        .sticky       (krl_geom_pos.g_curv.u_half_d.u_sum.sticky),
        .zero         (krl_geom_pos.g_curv.u_half_d.u_sum.s5_zero_q),
        .any_product  (|krl_geom_pos.g_curv.u_half_d.u_sum.s2_nonzero_q),
        .result       (krl_geom_pos.g_curv.u_half_d.u_sum.result)
    );

    krl_fp_mul_cover u_f_cover (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .operand_valid(valid_q[FCycle]),
        .sign         (krl_geom_pos.g_curv.u_f.s2_sign_q),
        .zero_operand (krl_geom_pos.g_curv.u_f.s2_exp_sum_q == '0),
        .exponent     (krl_geom_pos.g_curv.u_f.exponent),
        .mant         (krl_geom_pos.g_curv.u_f.mant),
        .guard        (krl_geom_pos.g_curv.u_f.guard),
        .sticky       (krl_geom_pos.g_curv.u_f.sticky),
        .result       (krl_geom_pos.g_curv.u_f.result)
    );
  end

  // Major-axis weights
  if (Cfg.en_aniso) begin : g_aniso
    // The side vectors start as the hit arrives, before valid_q holds it.
    logic [Latency:0] hit_valid;
    assign hit_valid = {valid_q, in_valid_i};

    // s1 on even cycles and s2 on odd cycles
    for (genvar k = 0; k < NumAxes; k++) begin : g_side
      krl_fp_sop_cover u_side_cover (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .operand_valid(hit_valid[SideCycle] || hit_valid[SideCycle+1]),
          .sign         (krl_geom_pos.g_aniso.g_side[k].u_side.u_sum.s5_sign_q),
          .exponent     (krl_geom_pos.g_aniso.g_side[k].u_side.u_sum.s5_exp_q),
          .mant         (krl_geom_pos.g_aniso.g_side[k].u_side.u_sum.mant),
          .guard        (krl_geom_pos.g_aniso.g_side[k].u_side.u_sum.guard),
          .sticky       (krl_geom_pos.g_aniso.g_side[k].u_side.u_sum.sticky),
          .zero         (krl_geom_pos.g_aniso.g_side[k].u_side.u_sum.s5_zero_q),
          .any_product  (|krl_geom_pos.g_aniso.g_side[k].u_side.u_sum.s2_nonzero_q),
          .result       (krl_geom_pos.g_aniso.g_side[k].u_side.u_sum.result)
      );
    end

    // s0x on even cycles and s0y on odd cycles
    krl_fp_sop_cover u_side0_cover (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .operand_valid(hit_valid[SideCycle] || hit_valid[SideCycle+1]),
        .sign         (krl_geom_pos.g_aniso.u_side0.u_sum.s5_sign_q),
        .exponent     (krl_geom_pos.g_aniso.u_side0.u_sum.s5_exp_q),
        .mant         (krl_geom_pos.g_aniso.u_side0.u_sum.mant),
        .guard        (krl_geom_pos.g_aniso.u_side0.u_sum.guard),
        .sticky       (krl_geom_pos.g_aniso.u_side0.u_sum.sticky),
        .zero         (krl_geom_pos.g_aniso.u_side0.u_sum.s5_zero_q),
        .any_product  (|krl_geom_pos.g_aniso.u_side0.u_sum.s2_nonzero_q),
        .result       (krl_geom_pos.g_aniso.u_side0.u_sum.result)
    );

    // cx on even cycles and cy on odd cycles
    krl_fp_sop_cover u_c_xy_cover (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .operand_valid(hit_valid[SideCycle] || hit_valid[SideCycle+1]),
        .sign         (krl_geom_pos.g_aniso.u_c_xy.u_sum.s5_sign_q),
        .exponent     (krl_geom_pos.g_aniso.u_c_xy.u_sum.s5_exp_q),
        .mant         (krl_geom_pos.g_aniso.u_c_xy.u_sum.mant),
        .guard        (krl_geom_pos.g_aniso.u_c_xy.u_sum.guard),
        .sticky       (krl_geom_pos.g_aniso.u_c_xy.u_sum.sticky),
        .zero         (krl_geom_pos.g_aniso.u_c_xy.u_sum.s5_zero_q),
        .any_product  (|krl_geom_pos.g_aniso.u_c_xy.u_sum.s2_nonzero_q),
        .result       (krl_geom_pos.g_aniso.u_c_xy.u_sum.result)
    );

    // cz on even cycles and s0z on odd cycles
    krl_fp_sop_cover u_c_z_cover (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .operand_valid(hit_valid[SideCycle] || hit_valid[SideCycle+1]),
        .sign         (krl_geom_pos.g_aniso.u_c_z.u_sum.s5_sign_q),
        .exponent     (krl_geom_pos.g_aniso.u_c_z.u_sum.s5_exp_q),
        .mant         (krl_geom_pos.g_aniso.u_c_z.u_sum.mant),
        .guard        (krl_geom_pos.g_aniso.u_c_z.u_sum.guard),
        .sticky       (krl_geom_pos.g_aniso.u_c_z.u_sum.sticky),
        .zero         (krl_geom_pos.g_aniso.u_c_z.u_sum.s5_zero_q),
        .any_product  (|krl_geom_pos.g_aniso.u_c_z.u_sum.s2_nonzero_q),
        .result       (krl_geom_pos.g_aniso.u_c_z.u_sum.result)
    );

    // w1 on even cycles and w2 on odd cycles
    krl_fp_sop_cover u_b_cover (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .operand_valid(valid_q[WeightCycle] || valid_q[WeightCycle+1]),
        .sign         (krl_geom_pos.g_aniso.u_b.u_sum.s5_sign_q),
        .exponent     (krl_geom_pos.g_aniso.u_b.u_sum.s5_exp_q),
        .mant         (krl_geom_pos.g_aniso.u_b.u_sum.mant),
        .guard        (krl_geom_pos.g_aniso.u_b.u_sum.guard),
        .sticky       (krl_geom_pos.g_aniso.u_b.u_sum.sticky),
        .zero         (krl_geom_pos.g_aniso.u_b.u_sum.s5_zero_q),
        .any_product  (|krl_geom_pos.g_aniso.u_b.u_sum.s2_nonzero_q),
        .result       (krl_geom_pos.g_aniso.u_b.u_sum.result)
    );

    // w0 beside w2 only, because the low parts of s0 and c are complete on that cycle alone
    krl_fp_sop_cover u_b0_cover (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .operand_valid(valid_q[WeightCycle+1]),
        .sign         (krl_geom_pos.g_aniso.u_b0.u_sum.s5_sign_q),
        .exponent     (krl_geom_pos.g_aniso.u_b0.u_sum.s5_exp_q),
        .mant         (krl_geom_pos.g_aniso.u_b0.u_sum.mant),
        .guard        (krl_geom_pos.g_aniso.u_b0.u_sum.guard),
        .sticky       (krl_geom_pos.g_aniso.u_b0.u_sum.sticky),
        .zero         (krl_geom_pos.g_aniso.u_b0.u_sum.s5_zero_q),
        .any_product  (|krl_geom_pos.g_aniso.u_b0.u_sum.s2_nonzero_q),
        .result       (krl_geom_pos.g_aniso.u_b0.u_sum.result)
    );

    // Second-order terms: w2 on odd cycles and w1 on the even cycle after
    krl_fp_sop_cover u_second_cover (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .operand_valid(valid_q[WeightCycle+1] || valid_q[WeightCycle+2]),
        .sign         (krl_geom_pos.g_aniso.u_second.u_sum.s5_sign_q),
        .exponent     (krl_geom_pos.g_aniso.u_second.u_sum.s5_exp_q),
        .mant         (krl_geom_pos.g_aniso.u_second.u_sum.mant),
        .guard        (krl_geom_pos.g_aniso.u_second.u_sum.guard),
        .sticky       (krl_geom_pos.g_aniso.u_second.u_sum.sticky),
        .zero         (krl_geom_pos.g_aniso.u_second.u_sum.s5_zero_q),
        .any_product  (|krl_geom_pos.g_aniso.u_second.u_sum.s2_nonzero_q),
        .result       (krl_geom_pos.g_aniso.u_second.u_sum.result)
    );

    // Second-order terms of w0, beside w2
    krl_fp_sop_cover u_second0_cover (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .operand_valid(valid_q[WeightCycle+1]),
        .sign         (krl_geom_pos.g_aniso.u_second0.u_sum.s5_sign_q),
        .exponent     (krl_geom_pos.g_aniso.u_second0.u_sum.s5_exp_q),
        .mant         (krl_geom_pos.g_aniso.u_second0.u_sum.mant),
        .guard        (krl_geom_pos.g_aniso.u_second0.u_sum.guard),
        .sticky       (krl_geom_pos.g_aniso.u_second0.u_sum.sticky),
        .zero         (krl_geom_pos.g_aniso.u_second0.u_sum.s5_zero_q),
        .any_product  (|krl_geom_pos.g_aniso.u_second0.u_sum.s2_nonzero_q),
        .result       (krl_geom_pos.g_aniso.u_second0.u_sum.result)
    );
  end

endmodule
