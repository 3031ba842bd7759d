// Bind macros of the FP32 operator covers
// The including file defines KRL_COVER_CLOCK and KRL_COVER_RESET as its clock and reset.

`define KRL_SOP_COVER(owner, name, sum, valid) \
  bind owner krl_fp_sop_cover name ( \
      .clk_i        (`KRL_COVER_CLOCK), \
      .rst_ni       (`KRL_COVER_RESET), \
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
      .clk_i        (`KRL_COVER_CLOCK), \
      .rst_ni       (`KRL_COVER_RESET), \
      .operand_valid(valid), \
      .sign         (mul.s2_sign_q), \
      .zero_operand (mul.s2_exp_sum_q == '0), \
      .exponent     (mul.exponent), \
      .mant         (mul.mant), \
      .guard        (mul.guard), \
      .sticky       (mul.sticky), \
      .result       (mul.result) \
  )
