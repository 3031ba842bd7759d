// FP32 sum-of-products cover points: round and pack outcomes
module krl_fp_sop_cover
  import krl_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        operand_valid,
    input logic                        sign,
    input krl_fp_exp_t                 exponent,
    input logic        [Fp32MantW-1:0] mant,
    input logic                        guard,
    input logic                        sticky,
    input logic                        zero,
    input logic                        any_product,
    input fp32_t                       result
);

  // Operands reach the pack step five cycles after they are presented, and the products of
  // stage 2 three cycles after that stage
  localparam int unsigned OperandToPack = 5;
  localparam int unsigned ProductToPack = 3;

  logic pack_valid;

  // The operator has no valid, so the owner's valid is delayed to the pack step.
  krl_cover_valid_delay #(
      .Depth(OperandToPack)
  ) u_pack_valid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(operand_valid),
      .valid_o(pack_valid)
  );

  logic round_up, carry;
  krl_fp_exp_t exp_rounded;
  fp32_t infinity, signed_zero, carried;

  assign round_up    = guard && (sticky || mant[0]);
  assign carry       = round_up && (&mant);
  assign exp_rounded = exponent + krl_fp_exp_t'(carry);
  assign infinity    = {sign, Fp32ExpMax, {Fp32FracW{1'b0}}};
  assign signed_zero = {sign, {(Fp32W - 1) {1'b0}}};
  assign carried     = {sign, exp_rounded[Fp32ExpW-1:0], {Fp32FracW{1'b0}}};

  saturate_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pack_valid && !zero && exp_rounded >= krl_fp_exp_t'(Fp32ExpMax) && result == infinity);
  flush_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pack_valid && !zero && exp_rounded <= 0 && result == signed_zero);
  carry_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pack_valid && !zero && carry && exp_rounded > 0 && exp_rounded < krl_fp_exp_t'(Fp32ExpMax)
      && result == carried);
  cancel_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pack_valid && zero && $past(
      any_product, ProductToPack
  ) && result == '0);

endmodule
