// Exact difference of two FP32 values as a rounded xf high part and its remainder
//
// hi is a - b rounded to nearest even and lo is (a - b) - hi, both xf, so hi + lo
// equals a - b exactly. Operands whose exponents are far apart pass through
// unchanged; otherwise the difference is formed exactly in a 50-bit field,
// normalized, rounded, and the remainder is renormalized.
module krl_fp_two_diff
  import krl_pkg::*;
#(
    parameter int unsigned Latency = 5
) (
    input  logic  clk_i,
    input  fp32_t a_i,
    input  fp32_t b_i,
    output xf_t   hi_o,
    output xf_t   lo_o
);

  localparam int unsigned Stages = 5;

  // The instance states the latency that its schedule expects.
  if (Latency != Stages) begin : g_bad_latency
    $error("krl_fp_two_diff has a fixed latency of five cycles");
  end

  // Beyond this exponent gap the smaller operand is under half an ulp of the larger one.
  localparam int unsigned FarGap = Fp32MantW + 2;
  localparam int unsigned NearGapMax = FarGap - 1;
  localparam int unsigned SumW = Fp32MantW + NearGapMax + 1;
  localparam int unsigned SumCountW = $clog2(SumW + 1);
  localparam int unsigned LowW = SumW - Fp32MantW;
  localparam int unsigned LowCountW = $clog2(LowW + 1);
  localparam int unsigned ExpCalcW = XfExpW + 3;
  localparam int unsigned ShiftW = $clog2(NearGapMax + 1);

  typedef logic signed [ExpCalcW-1:0] exp_calc_t;

  // Magnitude order
  fp32_t minuend, subtrahend, larger, smaller;
  logic swap;
  logic [Fp32ExpW-1:0] gap;

  always_comb begin
    minuend = a_i;
    subtrahend = {~b_i[Fp32W-1], b_i[Fp32W-2:0]};
    swap = subtrahend[Fp32MagW-1:0] > minuend[Fp32MagW-1:0];
    larger = swap ? subtrahend : minuend;
    smaller = swap ? minuend : subtrahend;
    gap = larger[Fp32MagW-1:Fp32FracW] - smaller[Fp32MagW-1:Fp32FracW];
  end

  fp32_t s1_larger_q, s1_smaller_q;
  logic [ShiftW-1:0] s1_gap_q;
  logic s1_far_q;

  always_ff @(posedge clk_i) begin
    s1_larger_q <= larger;
    s1_smaller_q <= smaller;
    s1_gap_q <= ShiftW'(gap);
    s1_far_q <= (gap >= Fp32ExpW'(FarGap)) || (smaller[Fp32MagW-1:Fp32FracW] == '0);
  end

  // Exact sum of the near case
  logic [SumW-1:0] larger_aligned, smaller_mant, near_sum;

  always_comb begin
    larger_aligned = SumW'({1'b1, s1_larger_q[Fp32FracW-1:0]}) << s1_gap_q;
    smaller_mant   = SumW'({1'b1, s1_smaller_q[Fp32FracW-1:0]});
    if (s1_larger_q[Fp32W-1] != s1_smaller_q[Fp32W-1]) begin
      near_sum = larger_aligned - smaller_mant;
    end else begin
      near_sum = larger_aligned + smaller_mant;
    end
  end

  fp32_t s2_larger_q, s2_smaller_q;
  logic [SumW-1:0] s2_sum_q;
  logic s2_far_q;

  always_ff @(posedge clk_i) begin
    s2_larger_q <= s1_larger_q;
    s2_smaller_q <= s1_smaller_q;
    s2_sum_q <= near_sum;
    s2_far_q <= s1_far_q;
  end

  // Normalize
  logic [SumCountW-1:0] sum_zeros;

  krl_fp_lzc #(
      .Width(SumW)
  ) u_sum_lzc (
      .in_i   (s2_sum_q),
      .count_o(sum_zeros)
  );

  fp32_t s3_larger_q, s3_smaller_q;
  logic [SumW-1:0] s3_norm_q;
  exp_calc_t s3_exp_q;
  logic s3_zero_q;
  logic s3_far_q;

  always_ff @(posedge clk_i) begin
    s3_larger_q <= s2_larger_q;
    s3_smaller_q <= s2_smaller_q;
    s3_norm_q <= s2_sum_q << sum_zeros;
    s3_exp_q   <= exp_calc_t'(s2_smaller_q[Fp32MagW-1:Fp32FracW]) + exp_calc_t'(XfRebias)
                + exp_calc_t'(SumW - 1 - Fp32FracW) - exp_calc_t'(sum_zeros);
    s3_zero_q <= s2_sum_q == '0;
    s3_far_q <= s2_far_q;
  end

  // Round the high part
  logic [Fp32MantW-1:0] hi_mant;
  logic [LowW-1:0] low_bits;
  logic guard, sticky, round_up;
  logic [Fp32MantW:0] hi_rounded;
  logic [LowW-1:0] lo_mag;

  always_comb begin
    hi_mant = s3_norm_q[SumW-1-:Fp32MantW];
    low_bits = s3_norm_q[LowW-1:0];
    guard = low_bits[LowW-1];
    sticky = |low_bits[LowW-2:0];
    round_up = guard && (sticky || hi_mant[0]);
    hi_rounded = {1'b0, hi_mant} + (Fp32MantW + 1)'(round_up);
    lo_mag = round_up ? LowW'(~low_bits + 1'b1) : low_bits;
  end

  fp32_t s4_larger_q, s4_smaller_q;
  logic [Fp32FracW-1:0] s4_hi_frac_q;
  logic [XfExpW-1:0] s4_hi_exp_q;
  exp_calc_t s4_ref_exp_q;
  logic [LowW-1:0] s4_lo_mag_q;
  logic s4_sign_q, s4_lo_sign_q;
  logic s4_zero_q;
  logic s4_far_q;

  always_ff @(posedge clk_i) begin
    s4_larger_q  <= s3_larger_q;
    s4_smaller_q <= s3_smaller_q;
    s4_hi_frac_q <= hi_rounded[Fp32MantW] ? '0 : hi_rounded[Fp32FracW-1:0];
    s4_hi_exp_q  <= XfExpW'(s3_exp_q + exp_calc_t'(hi_rounded[Fp32MantW]));
    s4_ref_exp_q <= s3_exp_q;
    s4_lo_mag_q  <= lo_mag;
    s4_sign_q    <= s3_larger_q[Fp32W-1];
    s4_lo_sign_q <= s3_larger_q[Fp32W-1] ^ round_up;
    s4_zero_q    <= s3_zero_q;
    s4_far_q     <= s3_far_q;
  end

  // Renormalize the remainder and pack
  logic [LowCountW-1:0] lo_zeros;
  logic [LowW-1:0] lo_norm;
  logic [XfExpW-1:0] lo_exp;
  xf_t hi, lo;

  krl_fp_lzc #(
      .Width(LowW)
  ) u_lo_lzc (
      .in_i   (s4_lo_mag_q),
      .count_o(lo_zeros)
  );

  always_comb begin
    lo_norm = s4_lo_mag_q << lo_zeros;
    lo_exp = XfExpW'(s4_ref_exp_q - exp_calc_t'(Fp32MantW) - exp_calc_t'(lo_zeros));

    hi = {s4_sign_q, s4_hi_exp_q, s4_hi_frac_q};
    if (lo_norm == '0) begin
      lo = {s4_lo_sign_q, {XfMagW{1'b0}}};
    end else begin
      lo = {s4_lo_sign_q, lo_exp, lo_norm[LowW-2-:XfFracW]};
    end

    if (s4_far_q) begin
      hi = xf_from_fp32(s4_larger_q);
      lo = xf_from_fp32(s4_smaller_q);
    end else if (s4_zero_q) begin
      hi = '0;
      lo = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    hi_o <= hi;
    lo_o <= lo;
  end

  // Assertions
`ifndef SYNTHESIS
  // The registers hold no result until the first operands have passed.
  logic filled = 1'b0;

  initial begin
    repeat (Stages) @(posedge clk_i);
    filled = 1'b1;
  end

  logic hi_zero_q, lo_zero_q;

  always_ff @(posedge clk_i) begin
    hi_zero_q <= s4_far_q ? s4_larger_q[Fp32MagW-1:Fp32FracW] == '0 : s4_zero_q;
    lo_zero_q <= s4_far_q ? s4_smaller_q[Fp32MagW-1:Fp32FracW] == '0
        : s4_zero_q || s4_lo_mag_q == '0;
  end

  xf_range_a :
  assert property (@(posedge clk_i) filled |-> xf_in_range(
      hi_o[XfMagW-1:0], hi_zero_q
  ) && xf_in_range(
      lo_o[XfMagW-1:0], lo_zero_q
  ));
`endif

endmodule
