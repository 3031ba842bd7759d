// Cover modules bound into the FP32 operators
//
// We bind by module rather than by instance. Coverage counts a point by its source line, summed
// over every instance and both builds, so each outcome is one point per operator, and an
// instance whose operands never reach it leaves no miss. The geometry unit testbench reads this
// file without the binds of the other units.

bind krl_fp_sop_sum krl_fp_sop_cover u_round_cover (
    .clk_i      (clk_i),
    .sign       (s5_sign_q),
    .exponent   (s5_exp_q),
    .mant       (mant),
    .guard      (guard),
    .sticky     (sticky),
    .zero       (s5_zero_q),
    .any_product(|s2_nonzero_q),
    .result     (result)
);

bind krl_fp_mul krl_fp_mul_cover u_round_cover (
    .clk_i       (clk_i),
    .sign        (s2_sign_q),
    .zero_operand(s2_exp_sum_q == '0),
    .exponent    (exponent),
    .mant        (mant),
    .guard       (guard),
    .sticky      (sticky),
    .result      (result)
);
