// One term of krl_fp_sop: partial products and sign, registered
module krl_fp_sop_term
  import krl_pkg::*;
#(
    parameter bit PowerOfTwoB = 1'b0
) (
    input  logic                 clk_i,
    input  xf_t                  a_i,
    input  xf_t                  b_i,
    input  logic                 neg_i,
    output logic [Fp32PartW-1:0] part_lo_o,
    output logic [Fp32PartW-1:0] part_hi_o,
    output logic                 sign_o
);

  // Partial products
  logic [Fp32MantW-1:0] mant_a, mant_b;
  logic [Fp32PartW-1:0] part_lo, part_hi;

  always_comb begin
    mant_a  = {1'b1, a_i[XfFracW-1:0]};
    mant_b  = {1'b1, PowerOfTwoB ? XfFracW'(0) : b_i[XfFracW-1:0]};
    part_lo = Fp32PartW'(mant_a * mant_b[Fp32SplitW-1:0]);
    part_hi = Fp32PartW'(mant_a * mant_b[Fp32MantW-1:Fp32SplitW]);
  end

  always_ff @(posedge clk_i) begin
    part_lo_o <= part_lo;
    part_hi_o <= part_hi;
    sign_o    <= a_i[XfW-1] ^ b_i[XfW-1] ^ neg_i;
  end

endmodule
