// FP32 sum of signed products with one rounding
//
// Every product is formed exactly and aligned to the largest one in a window of
// WinW bits below its leading bit. The aligned terms are added in carry-save
// form, and the sum is normalized and rounded once to nearest even. Bits that
// fall below the window are kept as a sticky bit, so the result is correctly
// rounded whenever at most one term loses bits; otherwise it is off by at most
// NumTerms window units before rounding. With PowerOfTwoB set, every b must be a
// power of two, and its fraction is taken as zero so that no multiplier is built.
module krl_fp_sop
  import krl_pkg::*;
#(
    parameter int unsigned NumTerms = 8,
    parameter int unsigned WinW = 96,
    parameter int unsigned Latency = 6,
    parameter bit PowerOfTwoB = 1'b0
) (
    input  logic                 clk_i,
    input  fp32_t [NumTerms-1:0] a_i,
    input  fp32_t [NumTerms-1:0] b_i,
    input  logic  [NumTerms-1:0] neg_i,
    output fp32_t                res_o
);

  localparam int unsigned Stages = 6;

  localparam int unsigned ProdW = 2 * Fp32MantW;
  localparam int unsigned SplitW = Fp32MantW / 2;
  localparam int unsigned PartW = Fp32MantW + SplitW;
  localparam int unsigned ExpSumW = Fp32ExpW + 1;
  localparam int unsigned ZerosW = $clog2(ProdW);
  localparam int unsigned ShiftW = $clog2(WinW + 1);
  localparam int unsigned SumW = WinW + $clog2(NumTerms) + 1;
  localparam int unsigned AbsW = SumW - 1;
  localparam int unsigned AbsCountW = $clog2(AbsW + 1);
  localparam int unsigned CountW = $clog2(NumTerms + 1);
  localparam int unsigned NumRows = NumTerms + 1;

  // The instance states the latency that its schedule expects.
  if (Latency != Stages) begin : g_bad_latency
    $error("krl_fp_sop has a fixed latency of six cycles");
  end

  if (WinW < ProdW) begin : g_bad_window
    $error("krl_fp_sop window must hold a full product");
  end

  function automatic logic [ZerosW-1:0] trailing_zeros(logic [Fp32MantW-1:0] value);
    logic [ZerosW-1:0] count;
    count = ZerosW'(Fp32MantW - 1);
    for (int i = Fp32MantW - 1; i >= 0; i--) begin
      if (value[i]) begin
        count = ZerosW'(i);
      end
    end
    return count;
  endfunction

  // Carry-save tree shape: every level turns each group of three rows into two.
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned rows;
    rows = NumRows;
    for (int unsigned l = 0; l < levels; l++) begin
      rows = rows - rows / 3;
    end
    return rows;
  endfunction

  function automatic int unsigned csa_levels();
    int unsigned rows;
    int unsigned levels;
    rows   = NumRows;
    levels = 0;
    while (rows > 2) begin
      rows = rows - rows / 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned CsaLevels = csa_levels();

  // Stage 1: partial products and exponents
  logic [NumTerms-1:0][PartW-1:0] part_lo, part_hi;
  logic [NumTerms-1:0][ExpSumW-1:0] exp_sum;
  logic [NumTerms-1:0][ ZerosW-1:0] zeros;
  logic [NumTerms-1:0] sign, nonzero;

  always_comb begin
    for (int i = 0; i < NumTerms; i++) begin
      logic [Fp32MantW-1:0] mant_a, mant_b;
      mant_a = {1'b1, a_i[i][Fp32FracW-1:0]};
      mant_b = {1'b1, PowerOfTwoB ? Fp32FracW'(0) : b_i[i][Fp32FracW-1:0]};
      nonzero[i] = (a_i[i][Fp32MagW-1:Fp32FracW] != '0) && (b_i[i][Fp32MagW-1:Fp32FracW] != '0);
      part_lo[i] = PartW'(mant_a * mant_b[SplitW-1:0]);
      part_hi[i] = PartW'(mant_a * mant_b[Fp32MantW-1:SplitW]);
      exp_sum[i] = '0;
      if (nonzero[i]) begin
        exp_sum[i] = ExpSumW'(a_i[i][Fp32MagW-1:Fp32FracW])
            + ExpSumW'(b_i[i][Fp32MagW-1:Fp32FracW]);
      end
      zeros[i] = ZerosW'(trailing_zeros(mant_a)) + ZerosW'(trailing_zeros(mant_b));
      sign[i]  = a_i[i][Fp32W-1] ^ b_i[i][Fp32W-1] ^ neg_i[i];
    end
  end

  logic [NumTerms-1:0][PartW-1:0] s1_part_lo_q, s1_part_hi_q;
  logic [NumTerms-1:0][ExpSumW-1:0] s1_exp_sum_q;
  logic [NumTerms-1:0][ ZerosW-1:0] s1_zeros_q;
  logic [NumTerms-1:0] s1_sign_q, s1_nonzero_q;

  always_ff @(posedge clk_i) begin
    s1_part_lo_q <= part_lo;
    s1_part_hi_q <= part_hi;
    s1_exp_sum_q <= exp_sum;
    s1_zeros_q   <= zeros;
    s1_sign_q    <= sign;
    s1_nonzero_q <= nonzero;
  end

  // Stage 2: full products, largest exponent and alignment
  logic [NumTerms-1:0][ProdW-1:0] product;
  logic [NumTerms-1:0] is_max;
  logic [ExpSumW-1:0] exp_max;
  logic [NumTerms-1:0][ExpSumW-1:0] shift_full;

  // The largest exponent is picked by comparing all pairs at once to keep the stage short.
  always_comb begin
    exp_max = '0;
    for (int i = 0; i < NumTerms; i++) begin
      product[i] = ProdW'(s1_part_lo_q[i]) + (ProdW'(s1_part_hi_q[i]) << SplitW);
      is_max[i]  = 1'b1;
      for (int j = 0; j < NumTerms; j++) begin
        if (s1_exp_sum_q[j] > s1_exp_sum_q[i]) begin
          is_max[i] = 1'b0;
        end
      end
      exp_max |= is_max[i] ? s1_exp_sum_q[i] : '0;
    end
    for (int i = 0; i < NumTerms; i++) begin
      shift_full[i] = exp_max - s1_exp_sum_q[i];
    end
  end

  logic [NumTerms-1:0][  ProdW-1:0] s2_product_q;
  logic [NumTerms-1:0][ExpSumW-1:0] s2_shift_q;
  logic [NumTerms-1:0][ ZerosW-1:0] s2_zeros_q;
  logic [NumTerms-1:0] s2_sign_q, s2_nonzero_q;
  logic [ExpSumW-1:0] s2_exp_max_q;

  always_ff @(posedge clk_i) begin
    s2_product_q <= product;
    s2_shift_q   <= shift_full;
    s2_zeros_q   <= s1_zeros_q;
    s2_sign_q    <= s1_sign_q;
    s2_nonzero_q <= s1_nonzero_q;
    s2_exp_max_q <= exp_max;
  end

  // Stage 3: align, negate and compress
  // A negative term is added as its one's complement plus one, or plus nothing
  // when it lost bits below the window. Every term then equals its window value
  // rounded toward minus infinity, and the sticky bit means slightly more.
  logic [NumTerms-1:0][SumW-1:0] term_row;
  logic [NumTerms-1:0] lost;
  logic [CountW-1:0] carry_count;

  always_comb begin
    carry_count = '0;
    for (int i = 0; i < NumTerms; i++) begin
      logic [  WinW-1:0] aligned;
      logic [ShiftW-1:0] shift;
      shift = (s2_shift_q[i] >= ExpSumW'(WinW)) ? ShiftW'(WinW) : ShiftW'(s2_shift_q[i]);
      aligned = {s2_product_q[i], {(WinW - ProdW) {1'b0}}} >> shift;
      lost[i] = s2_nonzero_q[i] &&
          (s2_shift_q[i] > ExpSumW'(WinW - ProdW) + ExpSumW'(s2_zeros_q[i]));
      term_row[i] = s2_sign_q[i] ? ~SumW'(aligned) : SumW'(aligned);
      carry_count += CountW'(s2_sign_q[i] && !lost[i]);
    end
  end

  logic [SumW-1:0] csa_in[NumRows];

  for (genvar i = 0; i < NumTerms; i++) begin : g_csa_in
    assign csa_in[i] = term_row[i];
  end
  assign csa_in[NumTerms] = SumW'(carry_count);

  for (genvar l = 0; l <= CsaLevels; l++) begin : g_csa_level
    localparam int unsigned InRows = l == 0 ? NumRows : rows_after(l - 1);
    localparam int unsigned Groups = l == 0 ? 0 : InRows / 3;
    localparam int unsigned OutRows = InRows - Groups;
    logic [SumW-1:0] rows[NumRows];
    if (l == 0) begin : g_first
      assign rows = csa_in;
    end else begin : g_compress
      for (genvar o = 0; o < NumRows; o++) begin : g_row
        if (o < 2 * Groups && o % 2 == 0) begin : g_sum
          assign rows[o] = g_csa_level[l-1].rows[3*(o/2)] ^ g_csa_level[l-1].rows[3*(o/2)+1]
                         ^ g_csa_level[l-1].rows[3*(o/2)+2];
        end else if (o < 2 * Groups) begin : g_carry
          assign rows[o] = {
            (g_csa_level[l-1].rows[3*(o/2)][SumW-2:0]
                & g_csa_level[l-1].rows[3*(o/2)+1][SumW-2:0])
                | (g_csa_level[l-1].rows[3*(o/2)][SumW-2:0]
                & g_csa_level[l-1].rows[3*(o/2)+2][SumW-2:0])
                | (g_csa_level[l-1].rows[3*(o/2)+1][SumW-2:0]
                & g_csa_level[l-1].rows[3*(o/2)+2][SumW-2:0]),
            1'b0
          };
        end else if (o < OutRows) begin : g_pass
          assign rows[o] = g_csa_level[l-1].rows[3*Groups+o-2*Groups];
        end else begin : g_idle
          assign rows[o] = '0;
        end
      end
    end
  end

  logic [SumW-1:0] s3_row_a_q, s3_row_b_q;
  logic s3_sticky_q;
  logic [ExpSumW-1:0] s3_exp_max_q;

  always_ff @(posedge clk_i) begin
    s3_row_a_q   <= g_csa_level[CsaLevels].rows[0];
    s3_row_b_q   <= g_csa_level[CsaLevels].rows[1];
    s3_sticky_q  <= |lost;
    s3_exp_max_q <= s2_exp_max_q;
  end

  // Stage 4: carry-propagate add and magnitude
  // A negative sum with a sticky bit has a magnitude just below its negation, so
  // the one's complement is taken instead of the two's complement.
  logic [SumW-1:0] sum_pos;
  logic [AbsW-1:0] sum_neg;
  logic negative;

  always_comb begin
    sum_pos  = s3_row_a_q + s3_row_b_q;
    sum_neg  = AbsW'(~s3_row_a_q + ~s3_row_b_q + SumW'(2));
    negative = sum_pos[SumW-1];
  end

  logic [AbsW-1:0] s4_mag_q;
  logic s4_sign_q, s4_sticky_q;
  logic [ExpSumW-1:0] s4_exp_max_q;

  always_ff @(posedge clk_i) begin
    if (!negative) begin
      s4_mag_q <= sum_pos[AbsW-1:0];
    end else if (s3_sticky_q) begin
      s4_mag_q <= ~sum_pos[AbsW-1:0];
    end else begin
      s4_mag_q <= sum_neg;
    end
    s4_sign_q    <= negative;
    s4_sticky_q  <= s3_sticky_q;
    s4_exp_max_q <= s3_exp_max_q;
  end

  // Stage 5: normalize
  logic [AbsCountW-1:0] mag_zeros;

  krl_fp_lzc #(
      .Width(AbsW)
  ) u_mag_lzc (
      .in_i   (s4_mag_q),
      .count_o(mag_zeros)
  );

  logic [AbsW-1:0] s5_norm_q;
  krl_fp_exp_t s5_exp_q;
  logic s5_sign_q, s5_sticky_q, s5_zero_q;

  // Window bit 0 weighs 2^(exp_max - WinW - 2 * Fp32Bias - 2 * Fp32FracW + ProdW).
  always_ff @(posedge clk_i) begin
    s5_norm_q <= s4_mag_q << mag_zeros;
    s5_exp_q    <= krl_fp_exp_t'(s4_exp_max_q) + krl_fp_exp_t'(AbsW - 1)
                 - krl_fp_exp_t'(mag_zeros) - krl_fp_exp_t'(WinW) - krl_fp_exp_t'(Fp32Bias)
                 + krl_fp_exp_t'(ProdW - 2 * Fp32FracW);
    s5_sign_q <= s4_sign_q;
    s5_sticky_q <= s4_sticky_q;
    s5_zero_q <= s4_mag_q == '0;
  end

  // Stage 6: round and pack
  logic [Fp32MantW-1:0] mant;
  logic guard, sticky;
  fp32_t result;

  always_comb begin
    mant   = s5_norm_q[AbsW-1-:Fp32MantW];
    guard  = s5_norm_q[AbsW-1-Fp32MantW];
    sticky = (|s5_norm_q[AbsW-2-Fp32MantW:0]) || s5_sticky_q;
    if (s5_zero_q) begin
      result = '0;
    end else begin
      result = fp32_round_pack(s5_sign_q, s5_exp_q, mant, guard, sticky);
    end
  end

  always_ff @(posedge clk_i) begin
    res_o <= result;
  end

`ifndef SYNTHESIS
  if (PowerOfTwoB) begin : g_power_check
    logic [NumTerms-1:0] b_fraction_set;

    for (genvar i = 0; i < NumTerms; i++) begin : g_term
      assign b_fraction_set[i] = b_i[i][Fp32FracW-1:0] != '0;
    end

    power_of_two_b_a :
    assert property (@(posedge clk_i) b_fraction_set == '0);
  end
`endif

endmodule
