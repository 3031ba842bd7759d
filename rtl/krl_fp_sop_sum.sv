// Stages 2 to 7 of krl_fp_sop: alignment, carry-save sum, normalize, round and low part
//
// We take the registered partial products and exponent sums of every term from
// krl_fp_sop_term, form the exact products and shift each one below the largest
// exponent in a window of WinW bits, and a second window sums the same products modulo its
// width, placed just above the bits that the first one drops. Both are compressed and added
// side by side, and stage 5 passes the second one to the normalizer when the first cancels to
// its zero band or to a sum too small for its error. When the lost products lie deep, the
// first sum holds the kept whole units exactly and the sign of the second one breaks a
// rounding tie. With HasLow set stages 6 and 7 round the residual a second time.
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
  localparam int unsigned NumWindows = 2;
  localparam int unsigned First = 0;
  localparam int unsigned Second = 1;

  // The second window reaches Rise bits higher than the first one's adder, so that it also
  // holds every sum that the first window left below 2^SmallW units. Its sign bit sits
  // CountW + Rise bits above its reference place.
  localparam int unsigned Rise = XfMantW + 1;
  localparam int unsigned SmallW = XfMantW + CountW;
  localparam int unsigned RowW = SumW + Rise;
  localparam int unsigned AbsRowW = RowW - 1;
  localparam int unsigned SpreadW = RowW + Fp32ProdW - 1;
  localparam int unsigned PlaceW = $clog2(SpreadW);
  localparam int Lift = int'(CountW) + 1 + int'(WinW) - int'(SumW);

  // Products that lost bits only this far below the first window add up to less than
  // a quarter ulp of any nonzero whole number of its units.
  localparam int unsigned DeepGap = CountW + XfMantW + 2;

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

  // Stage 2: full products, largest exponents and alignment
  logic [NumTerms-1:0][Fp32ProdW-1:0] product;
  logic [NumTerms-1:0] lost;
  logic [XfExpSumW-1:0] exp_max, exp_lost_max;
  logic [NumTerms-1:0][XfExpSumW-1:0] shift_full;
  logic deep;
  krl_fp_exp_t offset;

  // The largest exponents are picked by comparing all pairs at once to keep the stage short.
  function automatic logic [XfExpSumW-1:0] largest_exp(logic [NumTerms-1:0][XfExpSumW-1:0] exps,
                                                       logic [NumTerms-1:0] among);
    logic [XfExpSumW-1:0] largest;
    logic                 is_largest;
    largest = '0;
    for (int i = 0; i < NumTerms; i++) begin
      is_largest = among[i];
      for (int j = 0; j < NumTerms; j++) begin
        if (among[j] && exps[j] > exps[i]) begin
          is_largest = 1'b0;
        end
      end
      largest |= is_largest ? exps[i] : '0;
    end
    return largest;
  endfunction

  always_comb begin
    for (int i = 0; i < NumTerms; i++) begin
      product[i] = Fp32ProdW'(part_lo_i[i]) + (Fp32ProdW'(part_hi_i[i]) << Fp32SplitW);
    end
    exp_max = largest_exp(exp_sum_i, '1);
    for (int i = 0; i < NumTerms; i++) begin
      shift_full[i] = exp_max - exp_sum_i[i];
      lost[i] = nonzero_i[i] &&
          (shift_full[i] > XfExpSumW'(WinW - Fp32ProdW) + XfExpSumW'(zeros_i[i]));
    end

    exp_lost_max = largest_exp(exp_sum_i, lost);

    // The second window follows the highest lost product once it lies deep, and otherwise
    // continues the first window downward.
    deep = (|lost) && (exp_max - exp_lost_max > XfExpSumW'(WinW - 1 + DeepGap));
    if (deep) begin
      offset = krl_fp_exp_t'(exp_lost_max) - krl_fp_exp_t'(exp_max) + krl_fp_exp_t'(Lift);
    end else begin
      offset = krl_fp_exp_t'(Lift) - krl_fp_exp_t'(WinW);
    end
  end

  logic [NumTerms-1:0][Fp32ProdW-1:0] s2_product_q;
  logic [NumTerms-1:0][XfExpSumW-1:0] s2_shift_q;
  logic [NumTerms-1:0][Fp32ProdZerosW-1:0] s2_zeros_q;
  logic [NumTerms-1:0] s2_sign_q, s2_nonzero_q, s2_lost_q;
  logic [XfExpSumW-1:0] s2_exp_max_q;
  logic s2_deep_q;
  krl_fp_exp_t s2_offset_q;

  always_ff @(posedge clk_i) begin
    s2_product_q <= product;
    s2_shift_q   <= shift_full;
    s2_zeros_q   <= zeros_i;
    s2_sign_q    <= sign_i;
    s2_nonzero_q <= nonzero_i;
    s2_lost_q    <= lost;
    s2_exp_max_q <= exp_max;
    s2_deep_q    <= deep;
    s2_offset_q  <= offset;
  end

  // Stage 3: align, negate and compress
  // A negative term is added as its one's complement plus one, or plus nothing
  // when it lost bits below the window. Every term then equals its window value
  // rounded toward minus infinity, and the sticky bit means slightly more. A deep
  // negative term lies wholly below the window and gets its one back, so the first
  // sum holds exactly the whole units that the products kept and has no sticky bit.
  // The second window drops the bits above its top, which leaves every sum that
  // fits in it unchanged.
  logic [RowW-1:0] term_row[NumWindows][NumTerms];
  logic [NumTerms-1:0] lost_second;
  logic [CountW-1:0] carry_count[NumWindows], lost_count[NumWindows];

  always_comb begin
    for (int w = 0; w < NumWindows; w++) begin
      carry_count[w] = '0;
      lost_count[w]  = '0;
    end
    for (int i = 0; i < NumTerms; i++) begin
      logic        [  WinW-1:0] aligned;
      logic        [ShiftW-1:0] shift;
      logic        [  RowW-1:0] placed;
      krl_fp_exp_t              place;

      // A zero operand still yields the product of its implicit ones, so its shift saturates.
      shift = (s2_shift_q[i] >= XfExpSumW'(WinW) || !s2_nonzero_q[i]) ? ShiftW'(WinW)
          : ShiftW'(s2_shift_q[i]);
      aligned = {s2_product_q[i], {(WinW - Fp32ProdW) {1'b0}}} >> shift;
      term_row[First][i] = s2_sign_q[i] ? ~RowW'(aligned) : RowW'(aligned);
      carry_count[First] += CountW'(s2_sign_q[i] && (!s2_lost_q[i] || s2_deep_q));
      lost_count[First] += CountW'(s2_lost_q[i]);

      // Product bit 0 lands at place - (Fp32ProdW - 1) of the second window.
      place = krl_fp_exp_t'(WinW - 1) - s2_offset_q - krl_fp_exp_t'(s2_shift_q[i]);
      if (!s2_nonzero_q[i] || place < 0 || place >= krl_fp_exp_t'(SpreadW)) begin
        placed = '0;
      end else begin
        placed = RowW'((SpreadW'(s2_product_q[i]) << place[PlaceW-1:0]) >> (Fp32ProdW - 1));
      end
      lost_second[i] = s2_nonzero_q[i] &&
          (place + krl_fp_exp_t'(s2_zeros_q[i]) < krl_fp_exp_t'(Fp32ProdW - 1));
      term_row[Second][i] = s2_sign_q[i] ? ~placed : placed;
      carry_count[Second] += CountW'(s2_sign_q[i] && !lost_second[i]);
      lost_count[Second] += CountW'(lost_second[i]);
    end
  end

  logic [RowW-1:0] s3_row_a_q[NumWindows], s3_row_b_q[NumWindows];
  logic [NumWindows-1:0] s3_sticky_q;
  logic [CountW-1:0] s3_lost_count_q[NumWindows];
  logic [XfExpSumW-1:0] s3_exp_max_q;
  logic s3_deep_q;
  krl_fp_exp_t s3_offset_q;

  for (genvar w = 0; w < NumWindows; w++) begin : g_window
    logic [RowW-1:0] csa_in[NumRows];

    for (genvar i = 0; i < NumTerms; i++) begin : g_csa_in
      assign csa_in[i] = term_row[w][i];
    end
    assign csa_in[NumTerms] = RowW'(carry_count[w]);

    for (genvar l = 0; l <= CsaLevels; l++) begin : g_csa_level
      localparam int unsigned InRows = l == 0 ? NumRows : rows_after(l - 1);
      localparam int unsigned Groups = l == 0 ? 0 : InRows / 3;
      localparam int unsigned OutRows = InRows - Groups;
      logic [RowW-1:0] rows[NumRows];
      if (l == 0) begin : g_first
        assign rows = csa_in;
      end else begin : g_compress
        for (genvar o = 0; o < NumRows; o++) begin : g_row
          if (o < 2 * Groups && o % 2 == 0) begin : g_sum
            assign rows[o] = g_csa_level[l-1].rows[3*(o/2)] ^ g_csa_level[l-1].rows[3*(o/2)+1]
                           ^ g_csa_level[l-1].rows[3*(o/2)+2];
          end else if (o < 2 * Groups) begin : g_carry
            assign rows[o] = {
              (g_csa_level[l-1].rows[3*(o/2)][RowW-2:0]
                  & g_csa_level[l-1].rows[3*(o/2)+1][RowW-2:0])
                  | (g_csa_level[l-1].rows[3*(o/2)][RowW-2:0]
                  & g_csa_level[l-1].rows[3*(o/2)+2][RowW-2:0])
                  | (g_csa_level[l-1].rows[3*(o/2)+1][RowW-2:0]
                  & g_csa_level[l-1].rows[3*(o/2)+2][RowW-2:0]),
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

    always_ff @(posedge clk_i) begin
      s3_row_a_q[w] <= g_csa_level[CsaLevels].rows[0];
      s3_row_b_q[w] <= g_csa_level[CsaLevels].rows[1];
      s3_lost_count_q[w] <= lost_count[w];
    end
  end

  always_ff @(posedge clk_i) begin
    s3_sticky_q <= {|lost_second, |s2_lost_q && !s2_deep_q};
    s3_exp_max_q <= s2_exp_max_q;
    s3_deep_q <= s2_deep_q;
    s3_offset_q <= s2_offset_q;
  end

  // Stage 4: carry-propagate adds and magnitudes
  // A negative sum with a sticky bit has a magnitude just below its negation, so
  // the one's complement is taken instead of the two's complement. The first window
  // uses only the low SumW bits of its rows.
  logic [RowW-1:0] sum_pos[NumWindows];
  logic [AbsRowW-1:0] mag_pos[NumWindows], mag_floor[NumWindows], mag_neg[NumWindows];
  logic [NumWindows-1:0] negative;

  always_comb begin
    for (int w = 0; w < NumWindows; w++) begin
      sum_pos[w]   = s3_row_a_q[w] + s3_row_b_q[w];
      mag_pos[w]   = sum_pos[w][AbsRowW-1:0];
      mag_floor[w] = ~sum_pos[w][AbsRowW-1:0];
      mag_neg[w]   = AbsRowW'(~s3_row_a_q[w] + ~s3_row_b_q[w] + RowW'(2));
    end
    negative[First] = sum_pos[First][SumW-1];
    negative[Second] = sum_pos[Second][RowW-1];
    mag_pos[First][AbsRowW-1:AbsW] = '0;
    mag_floor[First][AbsRowW-1:AbsW] = '0;
    mag_neg[First][AbsRowW-1:AbsW] = '0;
  end

  logic [AbsRowW-1:0] s4_mag_q[NumWindows];
  logic [NumWindows-1:0] s4_sign_q, s4_sticky_q;
  logic [CountW-1:0] s4_zero_span_q[NumWindows];
  logic [XfExpSumW-1:0] s4_exp_max_q;
  logic s4_deep_q;
  krl_fp_exp_t s4_offset_q;

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NumWindows; w++) begin
      if (!negative[w]) begin
        s4_mag_q[w] <= mag_pos[w];
      end else if (s3_sticky_q[w]) begin
        s4_mag_q[w] <= mag_floor[w];
      end else begin
        s4_mag_q[w] <= mag_neg[w];
      end
      s4_zero_span_q[w] <= s3_lost_count_q[w] - CountW'(1);
    end
    s4_sign_q <= negative;
    s4_sticky_q <= s3_sticky_q;
    s4_exp_max_q <= s3_exp_max_q;
    s4_deep_q <= s3_deep_q;
    s4_offset_q <= s3_offset_q;
  end

  // Stage 5: zero bands, choice of window and normalize
  // Each product that lost bits was floored, so k of them leave the exact sum up to k window
  // units above the window sum. A negative window sum within k - 1 units of zero can thus
  // hide an exact zero, and every such sum is in the zero band. A magnitude of 0 already
  // covers the sums 0 and -1. Outside the band a first sum below 2^SmallW units is still
  // too close to its error of up to NumTerms units, so a shallow second window takes over.
  // A deep first sum is exact, and the second window takes it below 2^XfMantW units, where
  // it is the result itself.
  logic [NumWindows-1:0] near_zero, in_band;
  logic shallow, deep_small, cancel;

  always_comb begin
    for (int w = 0; w < NumWindows; w++) begin
      near_zero[w] = s4_sign_q[w] && s4_sticky_q[w] && s4_mag_q[w][AbsRowW-1:CountW] == '0
          && s4_mag_q[w][CountW-1:0] < s4_zero_span_q[w];
      in_band[w] = s4_mag_q[w] == '0 || near_zero[w];
    end
    shallow = !s4_deep_q && s4_mag_q[First][AbsRowW-1:SmallW] == '0;
    deep_small = s4_deep_q && s4_mag_q[First][AbsRowW-1:XfMantW] == '0;
    cancel = (s4_sticky_q[First] || s4_deep_q) && (in_band[First] || shallow || deep_small);
  end

  // The window is chosen before the normalizer, so that both share it. A second sum that
  // reaches above the first adder's width gives up its low Rise bits to the sticky bit.
  logic [AbsW-1:0] chosen_mag, norm;
  logic [AbsCountW-1:0] mag_zeros;
  logic second_high, second_sticky;
  krl_fp_exp_t norm_exp;

  always_comb begin
    second_high   = s4_mag_q[Second][AbsRowW-1:AbsW] != '0;
    second_sticky = s4_sticky_q[Second] || (second_high && s4_mag_q[Second][Rise-1:0] != '0);
    if (!cancel) begin
      chosen_mag = AbsW'(s4_mag_q[First]);
    end else if (second_high) begin
      chosen_mag = s4_mag_q[Second][AbsRowW-1:Rise];
    end else begin
      chosen_mag = AbsW'(s4_mag_q[Second]);
    end
  end

  krl_fp_lzc #(
      .Width(AbsW)
  ) u_mag_lzc (
      .in_i   (chosen_mag),
      .count_o(mag_zeros)
  );

  // Bit 0 of a window anchored at exponent sum e weighs
  // 2^(e - WinW - 2 * XfBias - 2 * XfFracW + Fp32ProdW).
  always_comb begin
    norm = chosen_mag << mag_zeros;
    norm_exp = krl_fp_exp_t'(s4_exp_max_q) + krl_fp_exp_t'(AbsW - 1) - krl_fp_exp_t'(mag_zeros)
             - krl_fp_exp_t'(WinW) - krl_fp_exp_t'(XfBias) + krl_fp_exp_t'(Fp32ProdW - 2 * XfFracW);
    if (cancel) begin
      norm_exp += s4_offset_q;
    end
    if (cancel && second_high) begin
      norm_exp += krl_fp_exp_t'(Rise);
    end
  end

  // A deep second window holds only the lost bits, and the first sum holds the whole units.
  // A nonzero first sum below 2^XfMantW units is the result, because the lost bits stay below
  // a quarter of its ulp, and the second window's sum becomes the low part. A larger one is
  // rounded instead, and the sign of the second sum tells on which side of it the exact value
  // lies.
  logic [XfMantW-1:0] whole_mag;
  logic [$clog2(XfMantW+1)-1:0] whole_zeros;
  logic use_whole, lost_above, lost_below;

  krl_fp_lzc #(
      .Width(XfMantW)
  ) u_whole_lzc (
      .in_i   (whole_mag),
      .count_o(whole_zeros)
  );

  always_comb begin
    whole_mag  = s4_mag_q[First][XfMantW-1:0];
    use_whole  = deep_small && whole_mag != '0;
    lost_above = s4_deep_q && !in_band[Second] && s4_sign_q[Second] == s4_sign_q[First];
    lost_below = s4_deep_q && !in_band[Second] && s4_sign_q[Second] != s4_sign_q[First];
  end

  logic [AbsW-1:0] s5_norm_q;
  krl_fp_exp_t s5_exp_q, s5_whole_exp_q;
  logic s5_sign_q, s5_sticky_q, s5_below_q, s5_zero_q;
  logic [XfMantW-1:0] s5_whole_mant_q;
  logic s5_whole_q, s5_whole_sign_q;

  always_ff @(posedge clk_i) begin
    s5_norm_q <= norm;
    s5_exp_q  <= norm_exp;
    if (cancel) begin
      s5_sign_q   <= s4_sign_q[Second];
      s5_sticky_q <= second_sticky;
      s5_below_q  <= 1'b0;
      s5_zero_q   <= in_band[Second] && !use_whole;
    end else begin
      s5_sign_q   <= s4_sign_q[First];
      s5_sticky_q <= s4_sticky_q[First] || lost_above;
      s5_below_q  <= lost_below;
      s5_zero_q   <= in_band[First];
    end
    s5_whole_q <= use_whole;
    s5_whole_sign_q <= s4_sign_q[First];
    s5_whole_mant_q <= whole_mag << whole_zeros;
    s5_whole_exp_q <= krl_fp_exp_t'(s4_exp_max_q) + krl_fp_exp_t'(XfMantW - 1)
                    - krl_fp_exp_t'(whole_zeros)
                    - krl_fp_exp_t'(WinW) - krl_fp_exp_t'(XfBias)
                    + krl_fp_exp_t'(Fp32ProdW - 2 * XfFracW);
  end

  // Stage 6: round and pack
  // A value just below an exact midpoint is passed on as a sticky bit without its guard.
  logic [XfMantW-1:0] mant;
  logic guard, sticky, rest;
  xf_t rounded, result;

  always_comb begin
    mant = s5_norm_q[AbsW-1-:XfMantW];
    rest = |s5_norm_q[AbsW-2-XfMantW:0];
    guard = s5_norm_q[AbsW-1-XfMantW] && (rest || !s5_below_q);
    sticky = rest || s5_sticky_q || s5_below_q;
    rounded = xf_round_pack(s5_sign_q, s5_exp_q, mant, guard, sticky);
    if (s5_whole_q) begin
      result = xf_round_pack(s5_whole_sign_q, s5_whole_exp_q, s5_whole_mant_q, 1'b0, 1'b0);
    end else if (s5_zero_q) begin
      result = '0;
    end else begin
      result = rounded;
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
    logic s5_second_zero_q;

    always_ff @(posedge clk_i) begin
      s5_fraction_q <= ~(LowW'('1) << mag_zeros);
      s5_second_zero_q <= in_band[Second];
    end

    logic [LowW-1:0] below, residual;
    logic round_up;
    logic [LowCountW-1:0] residual_zeros;
    xf_t second;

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
      second = s5_second_zero_q ? '0 : rounded;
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
    logic s6_sign_q, s6_sticky_q, s6_whole_q;
    xf_t s6_second_q;

    always_ff @(posedge clk_i) begin
      s6_residual_q <= residual;
      s6_zeros_q    <= residual_zeros;
      s6_exp_q      <= s5_exp_q - krl_fp_exp_t'(XfMantW);
      s6_sign_q     <= s5_sign_q ^ round_up;
      s6_sticky_q   <= s5_sticky_q;
      s6_whole_q    <= s5_whole_q;
      s6_second_q   <= second;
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
      end else if (res_exp == XfExpMax) begin
        low = '0;
      end else if (s6_whole_q) begin
        low = s6_second_q;
      end else if (s6_residual_q == '0) begin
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
