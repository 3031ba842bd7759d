// Sum-of-products cover points and range check: round and pack outcomes
module krl_fp_sop_cover
  import krl_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      operand_valid,
    input logic                      sign,
    input krl_fp_exp_t               exponent,
    input logic        [XfMantW-1:0] mant,
    input logic                      guard,
    input logic                      sticky,
    input logic                      zero,
    input logic                      any_product,
    input xf_t                       result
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
  xf_t carried;

  assign round_up    = guard && (sticky || mant[0]);
  assign carry       = round_up && (&mant);
  assign exp_rounded = exponent + krl_fp_exp_t'(carry);
  assign carried     = {sign, exp_rounded[XfExpW-1:0], {XfFracW{1'b0}}};

  carry_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pack_valid && !zero && carry && exp_rounded > 0 && exp_rounded < krl_fp_exp_t'(XfExpMax)
      && result == carried);
  cancel_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pack_valid && zero && $past(
      any_product, ProductToPack
  ) && result == '0);

  // A hit's sums are never flushed or saturated, and only a zero sum packs as zero.
  xf_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pack_valid |-> xf_in_range(
      result[XfMagW-1:0], zero
  ));

endmodule
