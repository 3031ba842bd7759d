// Cover modules of the FP32 operators, bound into the units that own them
//
// The operators carry no valid, so each cover is bound into the owning unit, one per operator
// instance, and takes the unit's valid at the cycle that presents the operands. Coverage still
// counts a point by its source line, summed over every instance and both builds, so each
// outcome stays one point per operator kind.

// Position phase
bind krl_geom_pos krl_geom_pos_fp_cover #(
    .Cfg         (Cfg),
    .Latency     (Latency),
    .CrossCycle  (CrossCycle),
    .WhitCycle   (WhitCycle),
    .DotCycle    (DotCycle),
    .QCycle      (QCycle),
    .FCycle      (FCycle),
    .FqCycle     (FqCycle),
    .SideCycle   (SideCycle),
    .ResidueCycle(ResidueCycle),
    .WeightCycle (WeightCycle)
) u_fp_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_q(valid_q)
);

// Attribute phase: A_uv on odd cycles only
bind krl_geom_attr krl_fp_sop_cover u_cross_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .operand_valid(valid_q[CrossCycle]),
    .sign         (u_cross.u_sum.s5_sign_q),
    .exponent     (u_cross.u_sum.s5_exp_q),
    .mant         (u_cross.u_sum.mant),
    .guard        (u_cross.u_sum.guard),
    .sticky       (u_cross.u_sum.sticky),
    .zero         (u_cross.u_sum.s5_zero_q),
    .any_product  (|u_cross.u_sum.s2_nonzero_q),
    .result       (u_cross.u_sum.result)
);

// Curvature: Newton residuals, r0 on odd cycles, r1 and r2 on even cycles
bind krl_curvature krl_fp_sop_cover u_newton_a_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .operand_valid(valid_q[Newton0Cycle] || valid_q[Newton0Cycle+1]),
    .sign         (u_newton_a.u_sum.s5_sign_q),
    .exponent     (u_newton_a.u_sum.s5_exp_q),
    .mant         (u_newton_a.u_sum.mant),
    .guard        (u_newton_a.u_sum.guard),
    .sticky       (u_newton_a.u_sum.sticky),
    .zero         (u_newton_a.u_sum.s5_zero_q),
    .any_product  (|u_newton_a.u_sum.s2_nonzero_q),
    .result       (u_newton_a.u_sum.result)
);

bind krl_curvature krl_fp_sop_cover u_newton_b_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .operand_valid(valid_q[Newton0Cycle+1]),
    .sign         (u_newton_b.u_sum.s5_sign_q),
    .exponent     (u_newton_b.u_sum.s5_exp_q),
    .mant         (u_newton_b.u_sum.mant),
    .guard        (u_newton_b.u_sum.guard),
    .sticky       (u_newton_b.u_sum.sticky),
    .zero         (u_newton_b.u_sum.s5_zero_q),
    .any_product  (|u_newton_b.u_sum.s2_nonzero_q),
    .result       (u_newton_b.u_sum.result)
);

// Curvature dots on both cycles, except the fourth, whose odd cycle sums zeros
bind krl_curvature krl_fp_sop_cover u_dot0_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .operand_valid(valid_q[QDotCycle] || valid_q[DiffDotCycle]),
    .sign         (g_dot[0].u_dot.u_sum.s5_sign_q),
    .exponent     (g_dot[0].u_dot.u_sum.s5_exp_q),
    .mant         (g_dot[0].u_dot.u_sum.mant),
    .guard        (g_dot[0].u_dot.u_sum.guard),
    .sticky       (g_dot[0].u_dot.u_sum.sticky),
    .zero         (g_dot[0].u_dot.u_sum.s5_zero_q),
    .any_product  (|g_dot[0].u_dot.u_sum.s2_nonzero_q),
    .result       (g_dot[0].u_dot.u_sum.result)
);

bind krl_curvature krl_fp_sop_cover u_dot1_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .operand_valid(valid_q[QDotCycle] || valid_q[DiffDotCycle]),
    .sign         (g_dot[1].u_dot.u_sum.s5_sign_q),
    .exponent     (g_dot[1].u_dot.u_sum.s5_exp_q),
    .mant         (g_dot[1].u_dot.u_sum.mant),
    .guard        (g_dot[1].u_dot.u_sum.guard),
    .sticky       (g_dot[1].u_dot.u_sum.sticky),
    .zero         (g_dot[1].u_dot.u_sum.s5_zero_q),
    .any_product  (|g_dot[1].u_dot.u_sum.s2_nonzero_q),
    .result       (g_dot[1].u_dot.u_sum.result)
);

bind krl_curvature krl_fp_sop_cover u_dot2_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .operand_valid(valid_q[QDotCycle] || valid_q[DiffDotCycle]),
    .sign         (g_dot[2].u_dot.u_sum.s5_sign_q),
    .exponent     (g_dot[2].u_dot.u_sum.s5_exp_q),
    .mant         (g_dot[2].u_dot.u_sum.mant),
    .guard        (g_dot[2].u_dot.u_sum.guard),
    .sticky       (g_dot[2].u_dot.u_sum.sticky),
    .zero         (g_dot[2].u_dot.u_sum.s5_zero_q),
    .any_product  (|g_dot[2].u_dot.u_sum.s2_nonzero_q),
    .result       (g_dot[2].u_dot.u_sum.result)
);

bind krl_curvature krl_fp_sop_cover u_dot3_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .operand_valid(valid_q[QDotCycle]),
    .sign         (g_dot[3].u_dot.u_sum.s5_sign_q),
    .exponent     (g_dot[3].u_dot.u_sum.s5_exp_q),
    .mant         (g_dot[3].u_dot.u_sum.mant),
    .guard        (g_dot[3].u_dot.u_sum.guard),
    .sticky       (g_dot[3].u_dot.u_sum.sticky),
    .zero         (g_dot[3].u_dot.u_sum.s5_zero_q),
    .any_product  (|g_dot[3].u_dot.u_sum.s2_nonzero_q),
    .result       (g_dot[3].u_dot.u_sum.result)
);

// Curvature scaled dots: s0 on odd cycles, s1 and s2 on even cycles
bind krl_curvature krl_fp_mul_cover u_scaled0_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .operand_valid(valid_q[Root0Cycle] || valid_q[Root12Cycle]),
    .sign         (g_scaled[0].u_scaled.s2_sign_q),
    .zero_operand (g_scaled[0].u_scaled.s2_exp_sum_q == '0),
    .exponent     (g_scaled[0].u_scaled.exponent),
    .mant         (g_scaled[0].u_scaled.mant),
    .guard        (g_scaled[0].u_scaled.guard),
    .sticky       (g_scaled[0].u_scaled.sticky),
    .result       (g_scaled[0].u_scaled.result)
);

bind krl_curvature krl_fp_mul_cover u_scaled1_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .operand_valid(valid_q[Root0Cycle] || valid_q[Root12Cycle]),
    .sign         (g_scaled[1].u_scaled.s2_sign_q),
    .zero_operand (g_scaled[1].u_scaled.s2_exp_sum_q == '0),
    .exponent     (g_scaled[1].u_scaled.exponent),
    .mant         (g_scaled[1].u_scaled.mant),
    .guard        (g_scaled[1].u_scaled.guard),
    .sticky       (g_scaled[1].u_scaled.sticky),
    .result       (g_scaled[1].u_scaled.result)
);

// Curvature facing test and final sum, once per hit
bind krl_curvature krl_fp_sop_cover u_facing_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .operand_valid(valid_q[Root12Cycle]),
    .sign         (u_facing.u_sum.s5_sign_q),
    .exponent     (u_facing.u_sum.s5_exp_q),
    .mant         (u_facing.u_sum.mant),
    .guard        (u_facing.u_sum.guard),
    .sticky       (u_facing.u_sum.sticky),
    .zero         (u_facing.u_sum.s5_zero_q),
    .any_product  (|u_facing.u_sum.s2_nonzero_q),
    .result       (u_facing.u_sum.result)
);

bind krl_curvature krl_fp_sop_cover u_sum_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .operand_valid(valid_q[SumCycle]),
    .sign         (u_sum.u_sum.s5_sign_q),
    .exponent     (u_sum.u_sum.s5_exp_q),
    .mant         (u_sum.u_sum.mant),
    .guard        (u_sum.u_sum.guard),
    .sticky       (u_sum.u_sum.sticky),
    .zero         (u_sum.u_sum.s5_zero_q),
    .any_product  (|u_sum.u_sum.s2_nonzero_q),
    .result       (u_sum.u_sum.result)
);

// Major axis: u on even cycles and v on odd cycles
bind krl_major_axis krl_fp_sop_cover u_image_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .operand_valid(valid_q[ImageCycle] || valid_q[ImageCycle+1]),
    .sign         (u_image.u_sum.s5_sign_q),
    .exponent     (u_image.u_sum.s5_exp_q),
    .mant         (u_image.u_sum.mant),
    .guard        (u_image.u_sum.guard),
    .sticky       (u_image.u_sum.sticky),
    .zero         (u_image.u_sum.s5_zero_q),
    .any_product  (|u_image.u_sum.s2_nonzero_q),
    .result       (u_image.u_sum.result)
);

// Geometry-LOD gate: the width of every accepted query
bind krl_lod_gate krl_fp_sop_cover u_width_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .operand_valid(valid_q[StageScreen]),
    .sign         (u_width.u_sum.s5_sign_q),
    .exponent     (u_width.u_sum.s5_exp_q),
    .mant         (u_width.u_sum.mant),
    .guard        (u_width.u_sum.guard),
    .sticky       (u_width.u_sum.sticky),
    .zero         (u_width.u_sum.s5_zero_q),
    .any_product  (|u_width.u_sum.s2_nonzero_q),
    .result       (u_width.u_sum.result)
);
