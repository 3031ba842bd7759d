// Sum of signed xf products with one rounding
//
// Every product is formed exactly and aligned under the one with the largest exponent sum in
// a window of WinW bits, where a product that reaches below the window is floored to its last
// place. A window sum that could hide an exact zero, or that is too small for its error, is
// replaced by a second window over the lost bits, so an exact zero returns +0. The sum is
// rounded to nearest even from its exact value, except where two or more products lose bits
// just below the window and the first sum is kept, because their floors can pass a rounding
// midpoint together, and where products also lose bits below the second window. Both stay
// within the bound in *Krump-LOD design*, section Geometry and the special-function unit.
// With PowerOfTwoB set, every b must be a power of two and no multiplier is built, and with
// HasLow set the rounding error is rounded once more and comes out as res_lo_o one cycle
// after res_o.
module krl_fp_sop
  import krl_pkg::*;
#(
    parameter int unsigned NumTerms = 8,
    parameter int unsigned WinW = 96,
    parameter int unsigned Latency = 6,
    parameter bit PowerOfTwoB = 1'b0,
    parameter bit HasLow = 1'b0
) (
    input  logic                clk_i,
    input  xf_t  [NumTerms-1:0] a_i,
    input  xf_t  [NumTerms-1:0] b_i,
    input  logic [NumTerms-1:0] neg_i,
    output xf_t                 res_o,
    output xf_t                 res_lo_o
);

  localparam int unsigned Stages = 6;

  // Stage 1 of every term is its own module, so that the sets with many terms
  // can be laid out as leaf modules.
  logic [NumTerms-1:0][Fp32PartW-1:0] s1_part_lo_q, s1_part_hi_q;
  logic [NumTerms-1:0][XfExpSumW-1:0] s1_exp_sum_q;
  logic [NumTerms-1:0][Fp32ProdZerosW-1:0] s1_zeros_q;
  logic [NumTerms-1:0] s1_sign_q, s1_nonzero_q;

  for (genvar i = 0; i < NumTerms; i++) begin : g_term
    krl_fp_sop_term #(
        .PowerOfTwoB(PowerOfTwoB)
    ) u_term (
        .clk_i    (clk_i),
        .a_i      (a_i[i]),
        .b_i      (b_i[i]),
        .neg_i    (neg_i[i]),
        .part_lo_o(s1_part_lo_q[i]),
        .part_hi_o(s1_part_hi_q[i]),
        .exp_sum_o(s1_exp_sum_q[i]),
        .zeros_o  (s1_zeros_q[i]),
        .sign_o   (s1_sign_q[i]),
        .nonzero_o(s1_nonzero_q[i])
    );
  end

  // Sum, normalize and round
  krl_fp_sop_sum #(
      .NumTerms(NumTerms),
      .WinW    (WinW),
      .HasLow  (HasLow)
  ) u_sum (
      .clk_i    (clk_i),
      .part_lo_i(s1_part_lo_q),
      .part_hi_i(s1_part_hi_q),
      .exp_sum_i(s1_exp_sum_q),
      .zeros_i  (s1_zeros_q),
      .sign_i   (s1_sign_q),
      .nonzero_i(s1_nonzero_q),
      .res_o    (res_o),
      .res_lo_o (res_lo_o)
  );

  // The instance states the latency that its schedule expects.
  if (Latency != Stages) begin : g_bad_latency
    $error("krl_fp_sop has a fixed latency of six cycles");
  end

  if (WinW < Fp32ProdW) begin : g_bad_window
    $error("krl_fp_sop window must hold a full product");
  end

`ifndef SYNTHESIS
  if (PowerOfTwoB) begin : g_power_check
    logic [NumTerms-1:0] b_fraction_set;

    for (genvar i = 0; i < NumTerms; i++) begin : g_term
      assign b_fraction_set[i] = b_i[i][XfFracW-1:0] != '0;
    end

    power_of_two_b_a :
    assert property (@(posedge clk_i) b_fraction_set == '0);
  end
`endif

endmodule
