// One term of krl_fp_sop: partial products and exponent sum, registered
module krl_fp_sop_term
  import krl_pkg::*;
#(
    parameter bit PowerOfTwoB = 1'b0
) (
    input  logic                      clk_i,
    input  xf_t                       a_i,
    input  xf_t                       b_i,
    input  logic                      neg_i,
    output logic [     Fp32PartW-1:0] part_lo_o,
    output logic [     Fp32PartW-1:0] part_hi_o,
    output logic [     XfExpSumW-1:0] exp_sum_o,
    output logic [Fp32ProdZerosW-1:0] zeros_o,
    output logic                      sign_o,
    output logic                      nonzero_o
);

  function automatic logic [Fp32ProdZerosW-1:0] trailing_zeros(logic [Fp32MantW-1:0] value);
    logic [Fp32ProdZerosW-1:0] count;
    count = Fp32ProdZerosW'(Fp32MantW - 1);
    for (int i = Fp32MantW - 1; i >= 0; i--) begin
      if (value[i]) begin
        count = Fp32ProdZerosW'(i);
      end
    end
    return count;
  endfunction

  // Partial products and exponent
  logic [Fp32MantW-1:0] mant_a, mant_b;
  logic [Fp32PartW-1:0] part_lo, part_hi;
  logic [XfExpSumW-1:0] exp_sum;
  logic [Fp32ProdZerosW-1:0] zeros;
  logic sign, nonzero;

  always_comb begin
    mant_a  = {1'b1, a_i[XfFracW-1:0]};
    mant_b  = {1'b1, PowerOfTwoB ? XfFracW'(0) : b_i[XfFracW-1:0]};
    nonzero = (a_i[XfMagW-1:XfFracW] != '0) && (b_i[XfMagW-1:XfFracW] != '0);
    part_lo = Fp32PartW'(mant_a * mant_b[Fp32SplitW-1:0]);
    part_hi = Fp32PartW'(mant_a * mant_b[Fp32MantW-1:Fp32SplitW]);
    exp_sum = '0;
    if (nonzero) begin
      exp_sum = XfExpSumW'(a_i[XfMagW-1:XfFracW]) + XfExpSumW'(b_i[XfMagW-1:XfFracW]);
    end
    zeros = Fp32ProdZerosW'(trailing_zeros(mant_a)) + Fp32ProdZerosW'(trailing_zeros(mant_b));
    sign  = a_i[XfW-1] ^ b_i[XfW-1] ^ neg_i;
  end

  always_ff @(posedge clk_i) begin
    part_lo_o <= part_lo;
    part_hi_o <= part_hi;
    exp_sum_o <= exp_sum;
    zeros_o   <= zeros;
    sign_o    <= sign;
    nonzero_o <= nonzero;
  end

endmodule
