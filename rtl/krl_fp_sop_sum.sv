// Stages 2 to 7 of krl_fp_sop: alignment, carry-save sum, normalize, round and low part
//
// We take the registered partial products and exponent sums of every term from
// krl_fp_sop_term, form the exact products and shift each one below the largest
// exponent in a window of WinW bits. The aligned terms and the carries of the
// negated ones are compressed to two rows, added, normalized and rounded once.
// With HasLow set, stages 6 and 7 round the residual a second time.
module krl_fp_sop_sum
  import krl_pkg::*;
#(
    parameter int unsigned NumTerms = 8,
    parameter int unsigned WinW = 96,
    parameter bit HasLow = 1'b0
) (
    input  logic                                    clk_i,
    input  logic [NumTerms-1:0][     Fp32PartW-1:0] part_lo_i,
    input  logic [NumTerms-1:0][     Fp32PartW-1:0] part_hi_i,
    input  logic [NumTerms-1:0][     XfExpSumW-1:0] exp_sum_i,
    input  logic [NumTerms-1:0][Fp32ProdZerosW-1:0] zeros_i,
    input  logic [NumTerms-1:0]                     sign_i,
    input  logic [NumTerms-1:0]                     nonzero_i,
    output xf_t                                     res_o,
    output xf_t                                     res_lo_o
);

  localparam int unsigned ShiftW = $clog2(WinW + 1);
  localparam int unsigned SumW = WinW + $clog2(NumTerms) + 1;
  localparam int unsigned AbsW = SumW - 1;
  localparam int unsigned AbsCountW = $clog2(AbsW + 1);
  localparam int unsigned CountW = $clog2(NumTerms + 1);
  localparam int unsigned NumRows = NumTerms + 1;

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

  // Stage 2: full products, largest exponent and alignment
  logic [NumTerms-1:0][Fp32ProdW-1:0] product;
  logic [NumTerms-1:0] is_max;
  logic [XfExpSumW-1:0] exp_max;
  logic [NumTerms-1:0][XfExpSumW-1:0] shift_full;

  // The largest exponent is picked by comparing all pairs at once to keep the stage short.
  always_comb begin
    exp_max = '0;
    for (int i = 0; i < NumTerms; i++) begin
      product[i] = Fp32ProdW'(part_lo_i[i]) + (Fp32ProdW'(part_hi_i[i]) << Fp32SplitW);
      is_max[i]  = 1'b1;
      for (int j = 0; j < NumTerms; j++) begin
        if (exp_sum_i[j] > exp_sum_i[i]) begin
          is_max[i] = 1'b0;
        end
      end
      exp_max |= is_max[i] ? exp_sum_i[i] : '0;
    end
    for (int i = 0; i < NumTerms; i++) begin
      shift_full[i] = exp_max - exp_sum_i[i];
    end
  end

  logic [NumTerms-1:0][Fp32ProdW-1:0] s2_product_q;
  logic [NumTerms-1:0][XfExpSumW-1:0] s2_shift_q;
  logic [NumTerms-1:0][Fp32ProdZerosW-1:0] s2_zeros_q;
  logic [NumTerms-1:0] s2_sign_q, s2_nonzero_q;
  logic [XfExpSumW-1:0] s2_exp_max_q;

  always_ff @(posedge clk_i) begin
    s2_product_q <= product;
    s2_shift_q   <= shift_full;
    s2_zeros_q   <= zeros_i;
    s2_sign_q    <= sign_i;
    s2_nonzero_q <= nonzero_i;
    s2_exp_max_q <= exp_max;
  end

  // Stage 3: align, negate and compress
  // A negative term is added as its one's complement plus one, or plus nothing
  // when it lost bits below the window. Every term then equals its window value
  // rounded toward minus infinity, and the sticky bit means slightly more.
  logic [NumTerms-1:0][SumW-1:0] term_row;
  logic [NumTerms-1:0] lost;
  logic [CountW-1:0] carry_count, lost_count;

  always_comb begin
    carry_count = '0;
    lost_count  = '0;
    for (int i = 0; i < NumTerms; i++) begin
      logic [  WinW-1:0] aligned;
      logic [ShiftW-1:0] shift;
      // A zero operand still yields the product of its implicit ones, so its shift saturates.
      shift = (s2_shift_q[i] >= XfExpSumW'(WinW) || !s2_nonzero_q[i]) ? ShiftW'(WinW)
          : ShiftW'(s2_shift_q[i]);
      aligned = {s2_product_q[i], {(WinW - Fp32ProdW) {1'b0}}} >> shift;
      lost[i] = s2_nonzero_q[i] &&
          (s2_shift_q[i] > XfExpSumW'(WinW - Fp32ProdW) + XfExpSumW'(s2_zeros_q[i]));
      term_row[i] = s2_sign_q[i] ? ~SumW'(aligned) : SumW'(aligned);
      carry_count += CountW'(s2_sign_q[i] && !lost[i]);
      lost_count += CountW'(lost[i]);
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
  logic [CountW-1:0] s3_lost_count_q;
  logic [XfExpSumW-1:0] s3_exp_max_q;

  always_ff @(posedge clk_i) begin
    s3_row_a_q <= g_csa_level[CsaLevels].rows[0];
    s3_row_b_q <= g_csa_level[CsaLevels].rows[1];
    s3_sticky_q <= |lost;
    s3_lost_count_q <= lost_count;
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
  logic [CountW-1:0] s4_zero_span_q;
  logic [XfExpSumW-1:0] s4_exp_max_q;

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
    s4_zero_span_q <= s3_lost_count_q - CountW'(1);
    s4_exp_max_q <= s3_exp_max_q;
  end

  // Stage 5: normalize and zero band
  // Each product that lost bits was floored, so k of them leave the exact sum up to k window
  // units above the window sum. A negative window sum within k - 1 units of zero can thus
  // hide an exact zero, and we return zero for every such sum. A magnitude of 0 already
  // covers the sums 0 and -1.
  logic near_zero;

  assign near_zero = s4_sign_q && s4_sticky_q && s4_mag_q[AbsW-1:CountW] == '0
      && s4_mag_q[CountW-1:0] < s4_zero_span_q;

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

  // Window bit 0 weighs 2^(exp_max - WinW - 2 * XfBias - 2 * XfFracW + Fp32ProdW).
  always_ff @(posedge clk_i) begin
    s5_norm_q <= s4_mag_q << mag_zeros;
    s5_exp_q    <= krl_fp_exp_t'(s4_exp_max_q) + krl_fp_exp_t'(AbsW - 1)
                 - krl_fp_exp_t'(mag_zeros) - krl_fp_exp_t'(WinW) - krl_fp_exp_t'(XfBias)
                 + krl_fp_exp_t'(Fp32ProdW - 2 * XfFracW);
    s5_sign_q <= s4_sign_q;
    s5_sticky_q <= s4_sticky_q;
    s5_zero_q <= s4_mag_q == '0 || near_zero;
  end

  // Stage 6: round and pack
  logic [XfMantW-1:0] mant;
  logic guard, sticky;
  xf_t result;

  always_comb begin
    mant   = s5_norm_q[AbsW-1-:XfMantW];
    guard  = s5_norm_q[AbsW-1-XfMantW];
    sticky = (|s5_norm_q[AbsW-2-XfMantW:0]) || s5_sticky_q;
    if (s5_zero_q) begin
      result = '0;
    end else begin
      result = xf_round_pack(s5_sign_q, s5_exp_q, mant, guard, sticky);
    end
  end

  always_ff @(posedge clk_i) begin
    res_o <= result;
  end

  // Stages 6 and 7: low part
  // The residual is the part that rounding dropped, negated when the mantissa was rounded up.
  // Lost bits make a rounded-up residual slightly smaller than that negation, so we take the
  // one's complement with the bits below the window's last place cleared. That keeps the
  // residual in whole window units, as the sum itself is.
  if (HasLow) begin : g_low
    localparam int unsigned LowW = AbsW - XfMantW;
    localparam int unsigned LowCountW = $clog2(LowW + 1);
    localparam int unsigned RoundW = LowW + 2;

    logic [LowW-1:0] s5_fraction_q;

    always_ff @(posedge clk_i) begin
      s5_fraction_q <= ~(LowW'('1) << mag_zeros);
    end

    logic [LowW-1:0] below, residual;
    logic round_up;
    logic [LowCountW-1:0] residual_zeros;

    always_comb begin
      below    = s5_norm_q[LowW-1:0];
      round_up = guard && (sticky || mant[0]);
      if (!round_up) begin
        residual = below;
      end else if (s5_sticky_q) begin
        residual = ~(below | s5_fraction_q);
      end else begin
        residual = -below;
      end
    end

    krl_fp_lzc #(
        .Width(LowW)
    ) u_residual_lzc (
        .in_i   (residual),
        .count_o(residual_zeros)
    );

    logic [LowW-1:0] s6_residual_q;
    logic [LowCountW-1:0] s6_zeros_q;
    krl_fp_exp_t s6_exp_q;
    logic s6_sign_q, s6_sticky_q;

    always_ff @(posedge clk_i) begin
      s6_residual_q <= residual;
      s6_zeros_q    <= residual_zeros;
      s6_exp_q      <= s5_exp_q - krl_fp_exp_t'(XfMantW);
      s6_sign_q     <= s5_sign_q ^ round_up;
      s6_sticky_q   <= s5_sticky_q;
    end

    // A zero or flushed sum passes its own signed zero, and an infinite one gives zero.
    logic [RoundW-1:0] low_norm;
    logic [XfExpW-1:0] res_exp;
    xf_t low;

    always_comb begin
      low_norm = {s6_residual_q, 2'b00} << s6_zeros_q;
      res_exp  = res_o[XfFracW+:XfExpW];
      if (res_exp == '0) begin
        low = res_o;
      end else if (res_exp == XfExpMax || s6_residual_q == '0) begin
        low = '0;
      end else begin
        low = xf_round_pack(
          s6_sign_q,
          s6_exp_q - krl_fp_exp_t'(s6_zeros_q),
          low_norm[RoundW-1-:XfMantW],
          low_norm[RoundW-1-XfMantW],
          (|low_norm[RoundW-2-XfMantW:0]) || s6_sticky_q
        );
      end
    end

    always_ff @(posedge clk_i) begin
      res_lo_o <= low;
    end
  end else begin : g_no_low
    assign res_lo_o = '0;
  end

  if (WinW < Fp32ProdW) begin : g_bad_window
    $error("krl_fp_sop_sum window must hold a full product");
  end

endmodule
