// Cover modules of the FP32 operators of the geometry unit testbench

`define KRL_SOP_COVER(owner, name, sum, valid) \
  bind owner krl_fp_sop_cover name ( \
      .clk_i        (clk), \
      .rst_ni       (rst_n), \
      .operand_valid(valid), \
      .sign         (sum.s5_sign_q), \
      .exponent     (sum.s5_exp_q), \
      .mant         (sum.mant), \
      .guard        (sum.guard), \
      .sticky       (sum.sticky), \
      .zero         (sum.s5_zero_q), \
      .any_product  (|sum.s2_nonzero_q), \
      .result       (sum.result) \
  )

`define KRL_MUL_COVER(owner, name, mul, valid) \
  bind owner krl_fp_mul_cover name ( \
      .clk_i        (clk), \
      .rst_ni       (rst_n), \
      .operand_valid(valid), \
      .sign         (mul.s2_sign_q), \
      .zero_operand (mul.s2_exp_sum_q == '0), \
      .exponent     (mul.exponent), \
      .mant         (mul.mant), \
      .guard        (mul.guard), \
      .sticky       (mul.sticky), \
      .result       (mul.result) \
  )

// The testbench drives a checked vector on every cycle from the first clock on
`KRL_SOP_COVER(tb_krl_geom, u_sop8_cover, u_sop8.u_sum, cycle != 0);
`KRL_SOP_COVER(tb_krl_geom, u_sop3_cover, u_sop3.u_sum, cycle != 0);
`KRL_SOP_COVER(tb_krl_geom, u_sop2_cover, u_sop2.u_sum, cycle != 0);
`KRL_SOP_COVER(tb_krl_geom, u_sop4p_cover, u_sop4p.u_sum, cycle != 0);
`KRL_MUL_COVER(tb_krl_geom, u_mul_cover, u_mul, cycle != 0);

`undef KRL_SOP_COVER
`undef KRL_MUL_COVER
