// Cover modules of the FP32 operators of the geometry unit testbench

// The testbench drives a checked vector on every cycle from the first clock on
bind tb_krl_geom krl_fp_sop_cover u_sop8_cover (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .operand_valid(cycle != 0),
    .sign         (u_sop8.u_sum.s5_sign_q),
    .exponent     (u_sop8.u_sum.s5_exp_q),
    .mant         (u_sop8.u_sum.mant),
    .guard        (u_sop8.u_sum.guard),
    .sticky       (u_sop8.u_sum.sticky),
    .zero         (u_sop8.u_sum.s5_zero_q),
    .any_product  (|u_sop8.u_sum.s2_nonzero_q),
    .result       (u_sop8.u_sum.result)
);

bind tb_krl_geom krl_fp_sop_cover u_sop3_cover (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .operand_valid(cycle != 0),
    .sign         (u_sop3.u_sum.s5_sign_q),
    .exponent     (u_sop3.u_sum.s5_exp_q),
    .mant         (u_sop3.u_sum.mant),
    .guard        (u_sop3.u_sum.guard),
    .sticky       (u_sop3.u_sum.sticky),
    .zero         (u_sop3.u_sum.s5_zero_q),
    .any_product  (|u_sop3.u_sum.s2_nonzero_q),
    .result       (u_sop3.u_sum.result)
);

bind tb_krl_geom krl_fp_sop_cover u_sop2_cover (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .operand_valid(cycle != 0),
    .sign         (u_sop2.u_sum.s5_sign_q),
    .exponent     (u_sop2.u_sum.s5_exp_q),
    .mant         (u_sop2.u_sum.mant),
    .guard        (u_sop2.u_sum.guard),
    .sticky       (u_sop2.u_sum.sticky),
    .zero         (u_sop2.u_sum.s5_zero_q),
    .any_product  (|u_sop2.u_sum.s2_nonzero_q),
    .result       (u_sop2.u_sum.result)
);

bind tb_krl_geom krl_fp_sop_cover u_sop4p_cover (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .operand_valid(cycle != 0),
    .sign         (u_sop4p.u_sum.s5_sign_q),
    .exponent     (u_sop4p.u_sum.s5_exp_q),
    .mant         (u_sop4p.u_sum.mant),
    .guard        (u_sop4p.u_sum.guard),
    .sticky       (u_sop4p.u_sum.sticky),
    .zero         (u_sop4p.u_sum.s5_zero_q),
    .any_product  (|u_sop4p.u_sum.s2_nonzero_q),
    .result       (u_sop4p.u_sum.result)
);

bind tb_krl_geom krl_fp_mul_cover u_mul_cover (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .operand_valid(cycle != 0),
    .sign         (u_mul.s2_sign_q),
    .zero_operand (u_mul.s2_exp_sum_q == '0),
    .exponent     (u_mul.exponent),
    .mant         (u_mul.mant),
    .guard        (u_mul.guard),
    .sticky       (u_mul.sticky),
    .result       (u_mul.result)
);
