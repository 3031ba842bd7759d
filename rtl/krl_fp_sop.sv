// Sum of signed xf products with one rounding
//
// Every product is formed exactly and the exact sum is rounded once to nearest even, however far
// apart the products lie and however many of them cancel. With PowerOfTwoB set, every b must be
// a power of two and no multiplier is built, and with HasLow set the rounding error is rounded
// once more and comes out as res_lo_o one cycle after res_o. HasTail also rounds that error to
// 48 bits and returns what res_lo_o leaves of it as res_tail_o, one more cycle later.
module krl_fp_sop
  import krl_pkg::*;
#(
    parameter int unsigned NumTerms = 8,
    parameter int unsigned Latency = 6,
    parameter bit PowerOfTwoB = 1'b0,
    parameter bit HasLow = 1'b0,
    parameter bit HasTail = 1'b0
) (
    input  logic                clk_i,
    input  xf_t  [NumTerms-1:0] a_i,
    input  xf_t  [NumTerms-1:0] b_i,
    input  logic [NumTerms-1:0] neg_i,
    output xf_t                 res_o,
    output xf_t                 res_lo_o,
    output xf_t                 res_tail_o
);

  localparam int unsigned Stages = 6;

  // Stage 1 of every term is its own module, so that the sets with many terms
  // can be laid out as leaf modules.
  logic [NumTerms-1:0][Fp32PartW-1:0] s1_part_lo_q, s1_part_hi_q;
  logic [NumTerms-1:0][XfExpW-1:0] exp_a, exp_b;
  logic [NumTerms-1:0] s1_sign_q;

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
        .sign_o   (s1_sign_q[i])
    );

    assign exp_a[i] = a_i[i][XfMagW-1:XfFracW];
    assign exp_b[i] = b_i[i][XfMagW-1:XfFracW];
  end

  // Order and place the products beside the multipliers, then sum, normalize and round
  krl_fp_sop_sum #(
      .NumTerms(NumTerms),
      .HasLow  (HasLow),
      .HasTail (HasTail)
  ) u_sum (
      .clk_i     (clk_i),
      .exp_a_i   (exp_a),
      .exp_b_i   (exp_b),
      .part_lo_i (s1_part_lo_q),
      .part_hi_i (s1_part_hi_q),
      .sign_i    (s1_sign_q),
      .res_o     (res_o),
      .res_lo_o  (res_lo_o),
      .res_tail_o(res_tail_o)
  );

  // The instance states the latency that its schedule expects.
  if (Latency != Stages) begin : g_bad_latency
    $error("krl_fp_sop has a fixed latency of six cycles");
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
