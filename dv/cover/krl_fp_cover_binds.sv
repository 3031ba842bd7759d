// Cover modules of the FP32 operators, bound into the units that own them
//
// The operators carry no valid, so each cover is bound into the owning unit, one per operator
// instance, and takes the unit's valid at the cycle that presents the operands. Coverage still
// counts a point by its source line, summed over every instance and both builds, so each
// outcome stays one point per operator kind.

`define KRL_COVER_CLOCK clk_i
`define KRL_COVER_RESET rst_ni
`include "krl_fp_cover_macros.svh"

// Position phase
bind krl_geom_pos krl_geom_pos_fp_cover #(
    .Cfg        (Cfg),
    .Latency    (Latency),
    .CrossCycle (CrossCycle),
    .WhitCycle  (WhitCycle),
    .DotCycle   (DotCycle),
    .QCycle     (QCycle),
    .HalfDCycle (HalfDCycle),
    .FCycle     (FCycle),
    .SideCycle  (SideCycle),
    .WeightCycle(WeightCycle)
) u_fp_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .in_valid_i(in_valid_i),
    .valid_q   (valid_q)
);

// Attribute phase: A_uv on odd cycles only
`KRL_SOP_COVER(krl_geom_attr, u_cross_cover, u_cross.u_sum, valid_q[CrossCycle]);

// Curvature: Newton residuals, r0 on odd cycles, r1 and r2 on even cycles
`KRL_SOP_COVER(krl_curvature, u_newton_a_cover, u_newton_a.u_sum,
               valid_q[Newton0Cycle] || valid_q[Newton0Cycle+1]);
`KRL_SOP_COVER(krl_curvature, u_newton_b_cover, u_newton_b.u_sum, valid_q[Newton0Cycle+1]);

// Curvature dots on both cycles, except the fourth, whose odd cycle sums zeros
`KRL_SOP_COVER(krl_curvature, u_dot0_cover, g_dot[0].u_dot.u_sum,
               valid_q[QDotCycle] || valid_q[QDotCycle+1]);
`KRL_SOP_COVER(krl_curvature, u_dot1_cover, g_dot[1].u_dot.u_sum,
               valid_q[QDotCycle] || valid_q[QDotCycle+1]);
`KRL_SOP_COVER(krl_curvature, u_dot2_cover, g_dot[2].u_dot.u_sum,
               valid_q[QDotCycle] || valid_q[QDotCycle+1]);
`KRL_SOP_COVER(krl_curvature, u_dot3_cover, g_dot[3].u_dot.u_sum, valid_q[QDotCycle]);

// Curvature scaled dots: s0 on odd cycles, s1 and s2 on even cycles
`KRL_MUL_COVER(krl_curvature, u_scaled0_cover, g_scaled[0].u_scaled,
               valid_q[Root0Cycle] || valid_q[Root12Cycle]);
`KRL_MUL_COVER(krl_curvature, u_scaled1_cover, g_scaled[1].u_scaled,
               valid_q[Root0Cycle] || valid_q[Root12Cycle]);

// Curvature products with F: s0 on odd cycles, s1 and s2 on even cycles
`KRL_MUL_COVER(krl_curvature, u_weighted0_cover, g_weighted[0].u_weighted,
               valid_q[ScaledCycle] || valid_q[ScaledCycle+1]);
`KRL_MUL_COVER(krl_curvature, u_weighted1_cover, g_weighted[1].u_weighted,
               valid_q[ScaledCycle] || valid_q[ScaledCycle+1]);

// Curvature facing test, normal sum and final sum, once per hit
`KRL_SOP_COVER(krl_curvature, u_facing_cover, u_facing.u_sum, valid_q[Root12Cycle]);
`KRL_SOP_COVER(krl_curvature, u_main_cover, u_main.u_sum, valid_q[Root12Cycle]);
`KRL_SOP_COVER(krl_curvature, u_sum_cover, u_sum.u_sum, valid_q[SumCycle]);

// Major axis: u on even cycles and v on odd cycles
`KRL_SOP_COVER(krl_major_axis, u_image_cover, u_image.u_sum,
               valid_q[ImageCycle] || valid_q[ImageCycle+1]);

// Geometry-LOD gate: the width of every accepted query
`KRL_SOP_COVER(krl_lod_gate, u_width_cover, u_width.u_sum, valid_q[StageScreen]);

`undef KRL_SOP_COVER
`undef KRL_MUL_COVER
`undef KRL_COVER_CLOCK
`undef KRL_COVER_RESET
