// xf product rounded once to nearest even
//
// It rounds with the same pack step as krl_fp_sop. The product is formed exactly
// from two half-width partial products and rounded in the third stage, and the
// result is then held to the latency that the instance asks for, from three to
// six cycles.
module krl_fp_mul
  import krl_pkg::*;
#(
    parameter int unsigned Latency = 6
) (
    input  logic clk_i,
    input  xf_t  a_i,
    input  xf_t  b_i,
    input  logic neg_i,
    output xf_t  res_o
);

  localparam int unsigned MinLatency = 3;
  localparam int unsigned MaxLatency = 6;
  localparam int unsigned HoldStages = Latency - 2;

  localparam int unsigned ProdW = 2 * XfMantW;
  localparam int unsigned SplitW = XfMantW / 2;
  localparam int unsigned PartW = XfMantW + SplitW;
  localparam int unsigned ExpSumW = XfExpSumW;

  // The instance states the latency that its schedule expects.
  if (Latency < MinLatency || Latency > MaxLatency) begin : g_bad_latency
    $error("krl_fp_mul has a latency of three to six cycles");
  end

  // Stage 1: partial products and exponent
  logic [XfMantW-1:0] mant_a, mant_b;
  logic [PartW-1:0] s1_part_lo_q, s1_part_hi_q;
  logic [ExpSumW-1:0] s1_exp_sum_q;
  logic s1_sign_q;

  assign mant_a = {1'b1, a_i[XfFracW-1:0]};
  assign mant_b = {1'b1, b_i[XfFracW-1:0]};

  // A zero exponent on either side is a zero operand, so the product underflows.
  always_ff @(posedge clk_i) begin
    s1_part_lo_q <= PartW'(mant_a * mant_b[SplitW-1:0]);
    s1_part_hi_q <= PartW'(mant_a * mant_b[XfMantW-1:SplitW]);
    if (a_i[XfMagW-1:XfFracW] == '0 || b_i[XfMagW-1:XfFracW] == '0) begin
      s1_exp_sum_q <= '0;
    end else begin
      s1_exp_sum_q <= ExpSumW'(a_i[XfMagW-1:XfFracW]) + ExpSumW'(b_i[XfMagW-1:XfFracW]);
    end
    s1_sign_q <= a_i[XfW-1] ^ b_i[XfW-1] ^ neg_i;
  end

  // Stage 2: full product
  logic [ProdW-1:0] s2_product_q;
  logic [ExpSumW-1:0] s2_exp_sum_q;
  logic s2_sign_q;

  always_ff @(posedge clk_i) begin
    s2_product_q <= ProdW'(s1_part_lo_q) + (ProdW'(s1_part_hi_q) << SplitW);
    s2_exp_sum_q <= s1_exp_sum_q;
    s2_sign_q    <= s1_sign_q;
  end

  // Stage 3: normalize by one bit, round and pack
  logic high;
  logic [XfMantW-1:0] mant;
  logic guard, sticky;
  krl_fp_exp_t exponent;
  xf_t result;

  always_comb begin
    high = s2_product_q[ProdW-1];
    if (high) begin
      mant   = s2_product_q[ProdW-1-:XfMantW];
      guard  = s2_product_q[ProdW-1-XfMantW];
      sticky = |s2_product_q[ProdW-2-XfMantW:0];
    end else begin
      mant   = s2_product_q[ProdW-2-:XfMantW];
      guard  = s2_product_q[ProdW-2-XfMantW];
      sticky = |s2_product_q[ProdW-3-XfMantW:0];
    end
    exponent = krl_fp_exp_t'(s2_exp_sum_q) - krl_fp_exp_t'(XfBias - 1) - krl_fp_exp_t'(!high);
    result   = xf_round_pack(s2_sign_q, exponent, mant, guard, sticky);
  end

  // Hold to the operator latency
  xf_t [HoldStages-1:0] res_q;

  always_ff @(posedge clk_i) begin
    res_q[0] <= result;
    for (int s = 1; s < HoldStages; s++) begin
      res_q[s] <= res_q[s-1];
    end
  end

  assign res_o = res_q[HoldStages-1];

endmodule
