// Stages 1 to 8 of krl_fp_sop: order, place, carry-save sum, normalize, round, low part and tail
//
// We add every exact product into one accumulator in which the products keep their true
// distances, except that an empty span of more than Gap bits under a product is closed up to
// exactly Gap bits. Whatever lies below such a span stays far under the last place of whatever
// lies above it, so the closed-up sum rounds just as the exact one does, and only the exponent
// has to add back the bits that were closed above its leading bit. With HasLow set, stages 6 and
// 7 round the residual of that sum once more. With HasTail set as well, stage 8 adds a third
// word, so that the three words hold the residual rounded to 48 bits.
module krl_fp_sop_sum
  import krl_pkg::*;
#(
    parameter int unsigned NumTerms = 8,
    parameter bit HasLow = 1'b0,
    parameter bit HasTail = 1'b0
) (
    input  logic                               clk_i,
    input  logic [NumTerms-1:0][   XfExpW-1:0] exp_a_i,
    input  logic [NumTerms-1:0][   XfExpW-1:0] exp_b_i,
    input  logic [NumTerms-1:0][Fp32PartW-1:0] part_lo_i,
    input  logic [NumTerms-1:0][Fp32PartW-1:0] part_hi_i,
    input  logic [NumTerms-1:0]                sign_i,
    output xf_t                                res_o,
    output xf_t                                res_lo_o,
    output xf_t                                res_tail_o
);

  localparam int unsigned CountW = $clog2(NumTerms + 1);

  // Products under an empty span of Gap bits add up to less than 2^-26 of the last place above
  // it, which keeps the rounding of the closed-up sum exact. The tail reads 48 bits and a guard
  // under the residual's leading bit, so with HasTail the span takes another 24 bits and
  // nothing under a closed span reaches those bits. Span is the largest distance kept between
  // the top bits of two neighbouring products.
  localparam int unsigned RoundedWords = HasTail ? 2 : 1;
  localparam int unsigned Gap = CountW + RoundedWords * XfMantW + 2;
  localparam int unsigned Span = Fp32ProdW + Gap;
  localparam int unsigned SpanW = $clog2(Span + 1);
  localparam int unsigned MaxPlace = (NumTerms - 1) * Span;
  localparam int unsigned PlaceW = $clog2(MaxPlace + 2);

  // The accumulator holds the sum's sign and growth above the first product.
  localparam int unsigned HeadW = CountW + 1;
  localparam int unsigned FieldW = MaxPlace + Fp32ProdW;
  localparam int unsigned AccW = HeadW + FieldW;
  localparam int unsigned MagW = AccW - 1;
  localparam int unsigned MagCountW = $clog2(MagW + 1);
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

  // Any bit of a magnitude below a place
  function automatic logic any_below(logic [MagW-1:0] value, krl_fp_exp_t place);
    if (place <= 0) begin
      return 1'b0;
    end
    return |(value & ~({MagW{1'b1}} << place[MagCountW-1:0]));
  endfunction

  // Stage 1: order the products by exponent sum beside the multipliers
  // A product comes after every product with a larger exponent sum and after equal ones with a
  // lower index. Its gap is the distance from the top bit of the product just ahead of it, cut
  // to Span. Every pair's difference is formed at once, so that the order and the gaps come from
  // the same subtraction.
  logic [NumTerms-1:0] nonzero;
  logic [NumTerms-1:0][XfExpSumW-1:0] exp_sum;
  logic [NumTerms-1:0][NumTerms-1:0] ahead;
  logic [NumTerms-1:0][NumTerms-1:0][SpanW-1:0] pair_gap;
  logic [NumTerms-1:0][SpanW-1:0] gap;

  always_comb begin
    for (int i = 0; i < NumTerms; i++) begin
      nonzero[i] = exp_a_i[i] != '0 && exp_b_i[i] != '0;
      exp_sum[i] = nonzero[i] ? XfExpSumW'(exp_a_i[i]) + XfExpSumW'(exp_b_i[i]) : '0;
    end

    for (int i = 0; i < NumTerms; i++) begin
      for (int j = 0; j < NumTerms; j++) begin
        logic [XfExpSumW:0] difference;
        difference = {1'b0, exp_sum[j]} - {1'b0, exp_sum[i]};
        ahead[i][j] = i != j && nonzero[j] && (!nonzero[i] || (!difference[XfExpSumW]
            && (difference != '0 || j < i)));
        pair_gap[i][j] = difference > (XfExpSumW + 1)'(Span) ? SpanW'(Span) : difference[SpanW-1:0];
      end
    end

    for (int i = 0; i < NumTerms; i++) begin
      logic nearest;
      gap[i] = '0;
      for (int j = 0; j < NumTerms; j++) begin
        nearest = ahead[i][j] && nonzero[i];
        for (int l = 0; l < NumTerms; l++) begin
          if (ahead[i][l] && ahead[l][j]) begin
            nearest = 1'b0;
          end
        end
        gap[i] |= nearest ? pair_gap[i][j] : '0;
      end
    end
  end

  logic [NumTerms-1:0] s1_nonzero_q;
  logic [NumTerms-1:0][XfExpSumW-1:0] s1_exp_sum_q;
  logic [NumTerms-1:0][NumTerms-1:0] s1_ahead_q;
  logic [NumTerms-1:0][SpanW-1:0] s1_gap_q;

  always_ff @(posedge clk_i) begin
    s1_nonzero_q <= nonzero;
    s1_exp_sum_q <= exp_sum;
    s1_ahead_q   <= ahead;
    s1_gap_q     <= gap;
  end

  // Stage 2: full products and places
  // A product's place is the sum of the gaps from the first product down to it, and its
  // excess is how many bits were closed up above it.
  logic [NumTerms-1:0][Fp32ProdW-1:0] product;
  logic [NumTerms-1:0][PlaceW-1:0] place;
  logic [NumTerms-1:0][XfExpSumW-1:0] excess;
  logic [XfExpSumW-1:0] exp_max;

  always_comb begin
    exp_max = '0;
    for (int i = 0; i < NumTerms; i++) begin
      product[i] = '0;
      if (s1_nonzero_q[i]) begin
        product[i] = Fp32ProdW'(part_lo_i[i]) + (Fp32ProdW'(part_hi_i[i]) << Fp32SplitW);
      end
      if (s1_nonzero_q[i] && s1_ahead_q[i] == '0) begin
        exp_max = s1_exp_sum_q[i];
      end
    end

    for (int i = 0; i < NumTerms; i++) begin
      place[i] = PlaceW'(s1_gap_q[i]);
      for (int j = 0; j < NumTerms; j++) begin
        if (s1_ahead_q[i][j]) begin
          place[i] += PlaceW'(s1_gap_q[j]);
        end
      end
      excess[i] = exp_max - s1_exp_sum_q[i] - XfExpSumW'(place[i]);
    end
  end

  logic [NumTerms-1:0][Fp32ProdW-1:0] s2_product_q;
  logic [NumTerms-1:0][PlaceW-1:0] s2_place_q;
  logic [NumTerms-1:0][XfExpSumW-1:0] s2_excess_q;
  logic [NumTerms-1:0][NumTerms-1:0] s2_ahead_q;
  logic [NumTerms-1:0] s2_sign_q, s2_nonzero_q;
  logic [XfExpSumW-1:0] s2_exp_max_q;

  always_ff @(posedge clk_i) begin
    s2_product_q <= product;
    s2_place_q   <= place;
    s2_excess_q  <= excess;
    s2_ahead_q   <= s1_ahead_q;
    s2_sign_q    <= sign_i & s1_nonzero_q;
    s2_nonzero_q <= s1_nonzero_q;
    s2_exp_max_q <= exp_max;
  end

  // Stage 3: align, negate and compress
  // A negative product is added as its one's complement over the whole accumulator, and the
  // count row adds its one.
  logic [AccW-1:0] term_row[NumTerms];
  logic [CountW-1:0] carry_count;

  always_comb begin
    carry_count = '0;
    for (int i = 0; i < NumTerms; i++) begin
      logic [FieldW-1:0] aligned;
      aligned = {s2_product_q[i], {MaxPlace{1'b0}}} >> s2_place_q[i];
      term_row[i] = s2_sign_q[i] ? ~AccW'(aligned) : AccW'(aligned);
      carry_count += CountW'(s2_sign_q[i]);
    end
  end

  logic [AccW-1:0] csa_in[NumRows];

  for (genvar i = 0; i < NumTerms; i++) begin : g_csa_in
    assign csa_in[i] = term_row[i];
  end
  assign csa_in[NumTerms] = AccW'(carry_count);

  for (genvar l = 0; l <= CsaLevels; l++) begin : g_csa_level
    localparam int unsigned InRows = l == 0 ? NumRows : rows_after(l - 1);
    localparam int unsigned Groups = l == 0 ? 0 : InRows / 3;
    localparam int unsigned OutRows = InRows - Groups;
    logic [AccW-1:0] rows[NumRows];
    if (l == 0) begin : g_first
      assign rows = csa_in;
    end else begin : g_compress
      for (genvar o = 0; o < NumRows; o++) begin : g_row
        if (o < 2 * Groups && o % 2 == 0) begin : g_sum
          assign rows[o] = g_csa_level[l-1].rows[3*(o/2)] ^ g_csa_level[l-1].rows[3*(o/2)+1]
                         ^ g_csa_level[l-1].rows[3*(o/2)+2];
        end else if (o < 2 * Groups) begin : g_carry
          assign rows[o] = {
            (g_csa_level[l-1].rows[3*(o/2)][AccW-2:0]
                & g_csa_level[l-1].rows[3*(o/2)+1][AccW-2:0])
                | (g_csa_level[l-1].rows[3*(o/2)][AccW-2:0]
                & g_csa_level[l-1].rows[3*(o/2)+2][AccW-2:0])
                | (g_csa_level[l-1].rows[3*(o/2)+1][AccW-2:0]
                & g_csa_level[l-1].rows[3*(o/2)+2][AccW-2:0]),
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

  logic [AccW-1:0] s3_row_a_q, s3_row_b_q;
  logic [NumTerms-1:0][PlaceW-1:0] s3_place_q;
  logic [NumTerms-1:0][XfExpSumW-1:0] s3_excess_q;
  logic [NumTerms-1:0][NumTerms-1:0] s3_ahead_q;
  logic [NumTerms-1:0] s3_nonzero_q;
  logic [XfExpSumW-1:0] s3_exp_max_q;

  always_ff @(posedge clk_i) begin
    s3_row_a_q   <= g_csa_level[CsaLevels].rows[0];
    s3_row_b_q   <= g_csa_level[CsaLevels].rows[1];
    s3_place_q   <= s2_place_q;
    s3_excess_q  <= s2_excess_q;
    s3_ahead_q   <= s2_ahead_q;
    s3_nonzero_q <= s2_nonzero_q;
    s3_exp_max_q <= s2_exp_max_q;
  end

  // Stage 4: carry-propagate adds and magnitude
  logic [AccW-1:0] sum_pos;
  logic [MagW-1:0] sum_neg;
  logic negative;

  always_comb begin
    sum_pos  = s3_row_a_q + s3_row_b_q;
    sum_neg  = MagW'(~s3_row_a_q + ~s3_row_b_q + AccW'(2));
    negative = sum_pos[AccW-1];
  end

  logic [MagW-1:0] s4_mag_q;
  logic s4_sign_q;
  logic [NumTerms-1:0][PlaceW-1:0] s4_place_q;
  logic [NumTerms-1:0][XfExpSumW-1:0] s4_excess_q;
  logic [NumTerms-1:0][NumTerms-1:0] s4_ahead_q;
  logic [NumTerms-1:0] s4_nonzero_q;
  logic [XfExpSumW-1:0] s4_exp_max_q;

  always_ff @(posedge clk_i) begin
    s4_mag_q     <= negative ? sum_neg : sum_pos[MagW-1:0];
    s4_sign_q    <= negative;
    s4_place_q   <= s3_place_q;
    s4_excess_q  <= s3_excess_q;
    s4_ahead_q   <= s3_ahead_q;
    s4_nonzero_q <= s3_nonzero_q;
    s4_exp_max_q <= s3_exp_max_q;
  end

  // Stage 5: normalize and find the exponent
  // The products whose top bit lies above the leading bit, or at most CountW places under it,
  // form a run from the first one in order, and the excess of the last of them is what was
  // closed up above the leading bit. A count of zero is CountW places above the first product's
  // top bit.
  logic [MagCountW-1:0] mag_zeros;
  logic [MagW-1:0] norm;
  logic [NumTerms-1:0] covered, last;
  logic [XfExpSumW-1:0] excess_sel;
  krl_fp_exp_t norm_exp, guard_place;

  // The count is taken per chunk and then from the first chunk that is not zero, because a
  // single tree of this width exceeds the synthesis front end's loop limit.
  localparam int unsigned ChunkW = MagW > 256 ? 64 : 16;
  localparam int unsigned ChunkCountW = $clog2(ChunkW + 1);
  localparam int unsigned MagChunks = (MagW + ChunkW - 1) / ChunkW;
  logic [MagChunks*ChunkW-1:0] mag_padded;
  logic [MagChunks-1:0] mag_chunk_set;
  logic [MagChunks-1:0][ChunkCountW-1:0] mag_chunk_zeros;
  localparam int unsigned MagFirstW = $clog2(MagChunks + 1);
  logic [MagFirstW-1:0] mag_first, mag_pick;

  assign mag_padded = {s4_mag_q, {(MagChunks * ChunkW - MagW) {1'b0}}};

  for (genvar c = 0; c < MagChunks; c++) begin : g_mag_chunk
    assign mag_chunk_set[MagChunks-1-c] = mag_padded[(MagChunks-c)*ChunkW-1-:ChunkW] != '0;

    krl_fp_lzc #(
        .Width(ChunkW)
    ) u_lzc (
        .in_i   (mag_padded[(MagChunks-c)*ChunkW-1-:ChunkW]),
        .count_o(mag_chunk_zeros[c])
    );
  end

  krl_fp_lzc #(
      .Width(MagChunks)
  ) u_mag_first (
      .in_i   (mag_chunk_set),
      .count_o(mag_first)
  );

  // A zero sum has no first chunk. Chunk 0 then stands in, whose low count bits are zero, so the
  // count is the padded width.
  assign mag_pick  = mag_first < MagFirstW'(MagChunks) ? mag_first : '0;
  assign mag_zeros = MagCountW'({mag_first, mag_chunk_zeros[mag_pick][ChunkCountW-2:0]});

  always_comb begin
    for (int i = 0; i < NumTerms; i++) begin
      covered[i] = s4_nonzero_q[i] && MagCountW'(s4_place_q[i]) <= mag_zeros;
    end
    excess_sel = '0;
    for (int i = 0; i < NumTerms; i++) begin
      last[i] = covered[i];
      for (int j = 0; j < NumTerms; j++) begin
        if (covered[j] && s4_ahead_q[j][i]) begin
          last[i] = 1'b0;
        end
      end
      excess_sel |= last[i] ? s4_excess_q[i] : '0;
    end

    // The first product's top bit weighs 2^(exp_max - 2045).
    norm = s4_mag_q << mag_zeros;
    norm_exp = krl_fp_exp_t'(s4_exp_max_q) - krl_fp_exp_t'(XfBias - 1) + krl_fp_exp_t'(CountW)
             - krl_fp_exp_t'(mag_zeros) - krl_fp_exp_t'(excess_sel);
    guard_place = krl_fp_exp_t'(MagW - 1 - XfMantW) - krl_fp_exp_t'(mag_zeros);
  end

  logic [XfMantW-1:0] s5_mant_q;
  logic s5_guard_q, s5_sticky_q, s5_sign_q, s5_zero_q;
  krl_fp_exp_t s5_exp_q;

  always_ff @(posedge clk_i) begin
    s5_mant_q   <= norm[MagW-1-:XfMantW];
    s5_guard_q  <= norm[MagW-1-XfMantW];
    s5_sticky_q <= any_below(s4_mag_q, guard_place);
    s5_sign_q   <= s4_sign_q;
    s5_zero_q   <= s4_mag_q == '0;
    s5_exp_q    <= norm_exp;
  end

  // Stage 6: round and pack
  logic [XfMantW-1:0] mant;
  logic guard, sticky;
  xf_t rounded, result;

  always_comb begin
    mant    = s5_mant_q;
    guard   = s5_guard_q;
    sticky  = s5_sticky_q;
    rounded = xf_round_pack(s5_sign_q, s5_exp_q, mant, guard, sticky);
    result  = s5_zero_q ? '0 : rounded;
  end

  always_ff @(posedge clk_i) begin
    res_o <= result;
  end

  // Stages 6 and 7: low part
  // The residual is what rounding dropped, negated when the mantissa was rounded up. Its
  // exponent takes the excess at its own leading bit, which can lie below another closed span.
  if (HasLow) begin : g_low
    localparam int unsigned LowW = MagW - XfMantW;
    localparam int unsigned LowCountW = $clog2(LowW + 1);
    localparam int unsigned RoundW = LowW + 2;

    // Counted in the magnitude, the residual's leading zeros are its own count plus mag_zeros +
    // XfMantW.
    logic [LowW-1:0] s5_below_q;
    logic [NumTerms-1:0][PlaceW-1:0] s5_place_q;
    logic [NumTerms-1:0][XfExpSumW-1:0] s5_excess_q;
    logic [NumTerms-1:0][NumTerms-1:0] s5_ahead_q;
    logic [NumTerms-1:0] s5_nonzero_q;
    krl_fp_exp_t s5_low_exp_q;
    krl_fp_exp_t s5_low_zeros_q;

    always_ff @(posedge clk_i) begin
      s5_below_q <= norm[LowW-1:0];
      s5_place_q <= s4_place_q;
      s5_excess_q <= s4_excess_q;
      s5_ahead_q <= s4_ahead_q;
      s5_nonzero_q <= s4_nonzero_q;
      s5_low_exp_q   <= krl_fp_exp_t'(s4_exp_max_q) - krl_fp_exp_t'(XfBias - 1)
                      + krl_fp_exp_t'(CountW) - krl_fp_exp_t'(mag_zeros) - krl_fp_exp_t'(XfMantW);
      s5_low_zeros_q <= krl_fp_exp_t'(mag_zeros) + krl_fp_exp_t'(XfMantW);
    end

    logic [LowW-1:0] residual;
    logic round_up;
    logic [LowCountW-1:0] residual_zeros;
    logic [NumTerms-1:0][PlaceW+1:0] low_place;

    always_comb begin
      round_up = guard && (sticky || mant[0]);
      residual = round_up ? -s5_below_q : s5_below_q;
      for (int i = 0; i < NumTerms; i++) begin
        low_place[i] = (PlaceW + 2)'(krl_fp_exp_t'(s5_place_q[i]) - s5_low_zeros_q);
      end
    end

    localparam int unsigned LowChunkW = LowW > 256 ? 64 : 16;
    localparam int unsigned LowChunkCountW = $clog2(LowChunkW + 1);
    localparam int unsigned LowChunks = (LowW + LowChunkW - 1) / LowChunkW;
    logic [LowChunks*LowChunkW-1:0] residual_padded;
    logic [LowChunks-1:0] residual_chunk_set;
    logic [LowChunks-1:0][LowChunkCountW-1:0] residual_chunk_zeros;
    localparam int unsigned LowFirstW = $clog2(LowChunks + 1);
    logic [LowFirstW-1:0] residual_first, residual_pick;

    assign residual_padded = {residual, {(LowChunks * LowChunkW - LowW) {1'b0}}};

    for (genvar c = 0; c < LowChunks; c++) begin : g_residual_chunk
      assign residual_chunk_set[LowChunks-1-c] =
          residual_padded[(LowChunks-c)*LowChunkW-1-:LowChunkW] != '0;

      krl_fp_lzc #(
          .Width(LowChunkW)
      ) u_lzc (
          .in_i   (residual_padded[(LowChunks-c)*LowChunkW-1-:LowChunkW]),
          .count_o(residual_chunk_zeros[c])
      );
    end

    krl_fp_lzc #(
        .Width(LowChunks)
    ) u_residual_first (
        .in_i   (residual_chunk_set),
        .count_o(residual_first)
    );

    assign residual_pick = residual_first < LowFirstW'(LowChunks) ? residual_first : '0;
    assign residual_zeros = LowCountW'({
      residual_first, residual_chunk_zeros[residual_pick][LowChunkCountW-2:0]
    });

    // A product whose top lies above the residual's top place is covered whatever its count.
    logic [LowW-1:0] s6_residual_q;
    logic [LowCountW-1:0] s6_zeros_q;
    logic [NumTerms-1:0] s6_above_q;
    logic [NumTerms-1:0][PlaceW+1:0] s6_place_q;
    logic [NumTerms-1:0][XfExpSumW-1:0] s6_excess_q;
    logic [NumTerms-1:0][NumTerms-1:0] s6_ahead_q;
    logic [NumTerms-1:0] s6_nonzero_q;
    krl_fp_exp_t s6_exp_q;
    logic s6_sign_q;

    always_ff @(posedge clk_i) begin
      s6_residual_q <= residual;
      s6_zeros_q    <= residual_zeros;
      for (int i = 0; i < NumTerms; i++) begin
        s6_above_q[i] <= krl_fp_exp_t'(s5_place_q[i]) <= s5_low_zeros_q;
      end
      s6_place_q   <= low_place;
      s6_excess_q  <= s5_excess_q;
      s6_ahead_q   <= s5_ahead_q;
      s6_nonzero_q <= s5_nonzero_q;
      s6_exp_q     <= s5_low_exp_q;
      s6_sign_q    <= s5_sign_q ^ round_up;
    end

    // A zero or flushed sum passes its own signed zero, and an infinite one gives zero.
    logic [RoundW-1:0] low_norm;
    logic [NumTerms-1:0] low_covered, low_last;
    logic [XfExpSumW-1:0] low_excess;
    logic [XfExpW-1:0] res_exp;
    krl_fp_exp_t low_exp;
    xf_t low;

    always_comb begin
      for (int i = 0; i < NumTerms; i++) begin
        low_covered[i] = s6_nonzero_q[i]
            && (s6_above_q[i] || LowCountW'(s6_place_q[i]) <= s6_zeros_q);
      end
      low_excess = '0;
      for (int i = 0; i < NumTerms; i++) begin
        low_last[i] = low_covered[i];
        for (int j = 0; j < NumTerms; j++) begin
          if (low_covered[j] && s6_ahead_q[j][i]) begin
            low_last[i] = 1'b0;
          end
        end
        low_excess |= low_last[i] ? s6_excess_q[i] : '0;
      end

      low_norm = {s6_residual_q, 2'b00} << s6_zeros_q;
      low_exp  = s6_exp_q - krl_fp_exp_t'(s6_zeros_q) - krl_fp_exp_t'(low_excess);
      res_exp  = res_o[XfFracW+:XfExpW];
      if (res_exp == '0) begin
        low = res_o;
      end else if (res_exp == XfExpMax) begin
        low = '0;
      end else if (s6_residual_q == '0) begin
        low = '0;
      end else begin
        low = xf_round_pack(
          s6_sign_q,
          low_exp,
          low_norm[RoundW-1-:XfMantW],
          low_norm[RoundW-1-XfMantW],
          |low_norm[RoundW-2-XfMantW:0]
        );
      end
    end

    always_ff @(posedge clk_i) begin
      res_lo_o <= low;
    end

    // Stages 7 and 8: tail
    // The residual rounded to 48 bits less the low word is what the tail holds. It fits 25 bits
    // at the place of the 48th bit, and it has the opposite sign when the low word was rounded
    // up. A zero or infinite sum passes the low word on.
    if (HasTail) begin : g_tail
      localparam int unsigned TailW = XfMantW + 1;
      localparam int unsigned TailCountW = $clog2(TailW + 1);
      localparam int unsigned LowGuard = RoundW - 1 - XfMantW;
      localparam int unsigned TailGuard = LowGuard - XfMantW;

      if (TailGuard < 1) begin : g_bad_tail
        $error("krl_fp_sop_sum: the residual is too narrow for a tail");
      end

      logic [XfMantW-1:0] tail_bits, tail_flip;
      logic [TailW-1:0] tail_mag;
      logic low_up, tail_up;

      always_comb begin
        tail_bits = low_norm[LowGuard-:XfMantW];
        tail_flip = ~tail_bits;
        low_up = low_norm[LowGuard] && (|low_norm[LowGuard-1:0] || low_norm[LowGuard+1]);
        tail_up = low_norm[TailGuard] && (|low_norm[TailGuard-1:0] || tail_bits[0]);
        if (low_up) begin
          tail_mag = TailW'(tail_flip) + TailW'(!tail_up);
        end else begin
          tail_mag = TailW'(tail_bits) + TailW'(tail_up);
        end
      end

      logic [TailW-1:0] s7_tail_q;
      krl_fp_exp_t s7_tail_exp_q;
      logic s7_tail_sign_q, s7_pass_q;

      always_ff @(posedge clk_i) begin
        s7_tail_q      <= tail_mag;
        s7_tail_exp_q  <= low_exp - krl_fp_exp_t'(XfMantW - 1);
        s7_tail_sign_q <= s6_sign_q ^ low_up;
        s7_pass_q      <= res_exp == '0 || res_exp == XfExpMax;
      end

      logic [TailCountW-1:0] tail_zeros;
      logic [TailW-1:0] tail_norm;
      xf_t tail;

      krl_fp_lzc #(
          .Width(TailW)
      ) u_tail_lzc (
          .in_i   (s7_tail_q),
          .count_o(tail_zeros)
      );

      always_comb begin
        tail_norm = s7_tail_q << tail_zeros;
        if (s7_pass_q) begin
          tail = res_lo_o;
        end else if (s7_tail_q == '0) begin
          tail = '0;
        end else begin
          // The bit under the mantissa is always zero, because the tail is below 2^24.
          tail = xf_round_pack(
            s7_tail_sign_q,
            s7_tail_exp_q - krl_fp_exp_t'(tail_zeros),
            tail_norm[TailW-1-:XfMantW],
            tail_norm[0],
            1'b0
          );
        end
      end

      always_ff @(posedge clk_i) begin
        res_tail_o <= tail;
      end
    end else begin : g_no_tail
      assign res_tail_o = '0;
    end
  end else begin : g_no_low
    assign res_lo_o   = '0;
    assign res_tail_o = '0;
  end

  if (HasTail && !HasLow) begin : g_bad_tail
    $error("krl_fp_sop_sum: a tail needs the low part");
  end

`ifndef SYNTHESIS
  // The stage registers hold no sum until the first operands have passed.
  localparam int unsigned FillCycles = 7;

  logic filled = 1'b0;

  initial begin
    repeat (FillCycles) @(posedge clk_i);
    filled = 1'b1;
  end

  // Each exponent takes the excess of exactly one product, or of none for a zero sum.
  last_onehot_a :
  assert property (@(posedge clk_i) filled |-> $onehot0(last));

  if (HasLow) begin : g_low_check
    low_last_onehot_a :
    assert property (@(posedge clk_i) filled |-> $onehot0(g_low.low_last));
  end
`endif

endmodule
