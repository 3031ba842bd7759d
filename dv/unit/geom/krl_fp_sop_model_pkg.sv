// Exact model of the xf sum of products on wide integers
package krl_fp_sop_model_pkg;

  localparam int unsigned ExpW = 11;
  localparam int unsigned FracW = 23;
  localparam int unsigned MantW = FracW + 1;
  localparam int unsigned XfW = 1 + ExpW + FracW;
  localparam int unsigned Bias = 1023;
  localparam int ExpTop = (1 << ExpW) - 1;

  // A value v is held as the integer v * 2^ScaleLog2. The smallest product of two nonzero
  // operands, exponent fields included, is 2^-2090 and the largest sum of eleven is below
  // 2^2054, so every sum is an integer that fits ExactW bits at this scale.
  localparam int unsigned ExactW = 4160;
  localparam int ScaleLog2 = 2090;

  typedef logic [XfW-1:0] xf_bits_t;
  typedef logic signed [ExactW-1:0] exact_t;

  localparam xf_bits_t One = {1'b0, ExpW'(Bias), FracW'(0)};

  typedef struct {
    xf_bits_t value;
    exact_t   magnitude;
  } rounded_t;

  typedef struct {
    exact_t exact;
    exact_t window_sum;
    int lost;
    int exp_max;
    int unit_log2;
    bit second;
    bit whole;
    bit deep;
    int lost_second;
    int unit_second_log2;
    xf_bits_t res;
    xf_bits_t res_lo;
    xf_bits_t exact_res;
    xf_bits_t exact_lo;
  } sop_model_t;

  function automatic int exp_of(xf_bits_t x);
    return int'(x[FracW+:ExpW]);
  endfunction

  function automatic bit is_zero_operand(xf_bits_t x);
    return exp_of(x) == 0;
  endfunction

  // Exact signed product at the model scale. The significands are multiplied in 64 bits, so
  // only the shift works on the wide integer.
  function automatic exact_t product(xf_bits_t a, xf_bits_t b, bit neg);
    /* verilator no_inline_task */
    exact_t p;
    longint unsigned mant;
    if (is_zero_operand(a) || is_zero_operand(b)) return '0;
    mant = longint'({1'b1, a[FracW-1:0]}) * longint'({1'b1, b[FracW-1:0]});
    p = exact_t'(mant);
    p = p <<< (exp_of(a) + exp_of(b) + ScaleLog2 - 2 * int'(Bias) - 2 * int'(FracW));
    return (a[XfW-1] ^ b[XfW-1] ^ neg) ? -p : p;
  endfunction

  // Word by word from the top, because a bit loop over ExactW is slow
  function automatic int bit_length(exact_t x);
    /* verilator no_inline_task */
    logic [63:0] word;
    for (int w = ExactW / 64 - 1; w >= 0; w--) begin
      word = x[w*64+:64];
      if (word != 0) begin
        for (int i = 63; i >= 0; i--) begin
          if (word[i]) return w * 64 + i + 1;
        end
      end
    end
    return 0;
  endfunction

  // Round a magnitude counted in units of 2^unit_log2 (at the model scale) to xf, nearest
  // even. Sticky means the true magnitude lies strictly inside the next unit, and below means
  // that it lies a little under the given magnitude. A magnitude that needs fewer than 24 bits
  // is kept as it is, so a sticky unit is then dropped.
  function automatic rounded_t round_units(bit sign, exact_t magnitude, bit sticky, int unit_log2,
                                           bit below = 1'b0);
    /* verilator no_inline_task */
    rounded_t r;
    int length, exponent;
    exact_t mant, rest;
    bit guard, up;
    length = bit_length(magnitude);
    r.magnitude = magnitude;
    if (length == 0) begin
      r.value = {sign, (XfW - 1)'(0)};
      return r;
    end
    if (length <= MantW) begin
      mant = magnitude << (MantW - length);
    end else begin
      mant  = magnitude >> (length - MantW);
      guard = magnitude[length-MantW-1];
      rest  = magnitude & ((exact_t'(1) << (length - MantW - 1)) - 1);
      up    = guard && (rest != 0 || (!below && (sticky || mant[0])));
      mant += exact_t'(up);
      if (mant[MantW]) begin
        mant = mant >> 1;
        length++;
      end
      r.magnitude = mant << (length - MantW);
    end
    exponent = length - 1 + unit_log2 - ScaleLog2 + int'(Bias);
    if (exponent >= ExpTop) r.value = {sign, ExpW'(ExpTop), FracW'(0)};
    else if (exponent <= 0) r.value = {sign, (XfW - 1)'(0)};
    else r.value = {sign, ExpW'(exponent), mant[FracW-1:0]};
    return r;
  endfunction

  function automatic exact_t magnitude_of(exact_t x);
    return x < 0 ? -x : x;
  endfunction

  // Magnitude of a window value, one less for a negative one with a fraction
  function automatic exact_t floor_magnitude_of(exact_t whole, bit fraction);
    return whole < 0 ? -whole - exact_t'(fraction) : whole;
  endfunction

  // A window value held as a whole part and a flag for a fraction strictly between 0 and 1
  function automatic rounded_t round_window(exact_t whole, bit fraction, int unit_log2);
    /* verilator no_inline_task */
    exact_t magnitude;
    if (whole >= 0) return round_units(1'b0, whole, fraction, unit_log2);
    magnitude = -whole;
    if (fraction) magnitude -= 1;
    return round_units(1'b1, magnitude, fraction, unit_log2);
  endfunction

  function automatic bit fp_is_zero(xf_bits_t x);
    return exp_of(x) == 0;
  endfunction

  function automatic bit fp_is_inf(xf_bits_t x);
    return exp_of(x) == ExpTop;
  endfunction

  // Low part of a result: the value minus the result, as a whole part and fraction flag
  function automatic xf_bits_t low_part(xf_bits_t res, rounded_t rounded, exact_t whole,
                                        bit fraction, int unit_log2);
    /* verilator no_inline_task */
    exact_t   residual;
    rounded_t low;
    if (fp_is_zero(res)) return res;
    if (fp_is_inf(res)) return '0;
    residual = whole - (res[XfW-1] ? -rounded.magnitude : rounded.magnitude);
    if (residual == 0 || (fraction && residual == -1)) return '0;
    low = round_window(residual, fraction, unit_log2);
    return low.value;
  endfunction

  // Model of the operator. The window's last place is 2^(Ea + Eb + 2 - WinW) for the product
  // with the largest exponent sum, and every product is floored to it. With k products losing
  // bits, a window sum from -(k - 1) units up to 0 is in the zero band, and so are 0 and -1
  // for any k. A zero window sum without lost bits returns zero, and a sum in the band with
  // lost bits is taken from the second window.
  function automatic sop_model_t sop_model(xf_bits_t a[], xf_bits_t b[], bit neg[],
                                           int unsigned win_w);
    /* verilator no_inline_task */
    sop_model_t m;
    exact_t p, unit_mask;
    int exp_max;
    rounded_t rounded, exact_rounded;
    bit fraction;

    m.exact = '0;
    m.second = 1'b0;
    m.whole = 1'b0;
    m.deep = 1'b0;
    m.lost_second = 0;
    m.unit_second_log2 = 0;
    exp_max = -1;
    foreach (a[i]) begin
      m.exact += product(a[i], b[i], neg[i]);
      if (!is_zero_operand(a[i]) && !is_zero_operand(b[i])) begin
        if (exp_of(a[i]) + exp_of(b[i]) > exp_max) exp_max = exp_of(a[i]) + exp_of(b[i]);
      end
    end

    // Exact sum rounded once
    exact_rounded = round_units(m.exact < 0, magnitude_of(m.exact), 1'b0, 0);
    m.exact_res = m.exact == 0 ? '0 : exact_rounded.value;
    m.exact_lo = low_part(m.exact_res, exact_rounded, m.exact, 1'b0, 0);

    // Window sum
    m.window_sum = '0;
    m.lost = 0;
    m.exp_max = exp_max;
    if (exp_max < 0) begin
      m.unit_log2 = 0;
      m.res = '0;
      m.res_lo = '0;
      return m;
    end
    m.unit_log2 = exp_max + ScaleLog2 - 2 * int'(Bias) - 2 * (int'(MantW) - 1)
                + 2 * int'(MantW) - int'(win_w);
    unit_mask = (exact_t'(1) <<< m.unit_log2) - 1;
    foreach (a[i]) begin
      p = product(a[i], b[i], neg[i]);
      m.window_sum += p >>> m.unit_log2;
      if ((p & unit_mask) != 0) m.lost++;
    end

    fraction = m.lost > 0;
    if (fraction && deep_loss(m, a, b, win_w)) return second_window(m, a, b, neg, win_w);
    if (in_zero_band(m.window_sum, m.lost)) begin
      if (fraction) return second_window(m, a, b, neg, win_w);
      m.res = '0;
      m.res_lo = '0;
      return m;
    end
    if (fraction && !deep_loss(
            m, a, b, win_w
        ) && floor_magnitude(
            m.window_sum
        ) < (exact_t'(1) <<< small_log2(
            a.size()
        ))) begin
      return second_window(m, a, b, neg, win_w);
    end
    rounded = round_window(m.window_sum, fraction, m.unit_log2);
    m.res = rounded.value;
    m.res_lo = low_part(m.res, rounded, m.window_sum, fraction, m.unit_log2);
    return m;
  endfunction

  // A first sum with lost products whose magnitude (floored) is below 2^(24 + c) units
  // cannot hold 24 bits beyond its error, so a second window that is not deep takes it.
  function automatic int small_log2(int terms);
    return int'(MantW) + $clog2(terms + 1);
  endfunction

  function automatic exact_t floor_magnitude(exact_t window_sum);
    return window_sum < 0 ? -window_sum - 1 : window_sum;
  endfunction

  // The highest product with lost bits has its top place more than c + 26 places below the
  // first window's last place.
  function automatic bit deep_loss(sop_model_t m, xf_bits_t a[], xf_bits_t b[], int unsigned win_w);
    /* verilator no_inline_task */
    exact_t unit_mask;
    int exp_lost_max;
    exp_lost_max = -1;
    unit_mask = (exact_t'(1) <<< m.unit_log2) - 1;
    foreach (a[i]) begin
      if ((product(
              a[i], b[i], 1'b0
          ) & unit_mask) != 0 && exp_of(
              a[i]
          ) + exp_of(
              b[i]
          ) > exp_lost_max) begin
        exp_lost_max = exp_of(a[i]) + exp_of(b[i]);
      end
    end
    return int'(win_w) - 1 - (m.exp_max - exp_lost_max) < -($clog2(a.size() + 1) + int'(MantW) + 2);
  endfunction

  function automatic bit in_zero_band(exact_t window_sum, int lost);
    return window_sum == 0 || (lost > 0 && window_sum < 0
        && window_sum >= -exact_t'(lost > 2 ? lost - 1 : 1));
  endfunction

  // Sign of a product and its magnitude cut to whole units, that is rounded toward zero
  function automatic exact_t truncate_units(exact_t p, int unit_log2);
    return p < 0 ? -((-p) >>> unit_log2) : p >>> unit_log2;
  endfunction

  // The second window. Its sign bit lies c = clog2(n + 1) places above the first window's
  // last place, or, when the highest product with lost bits (exponent sum El) has its top
  // place more than c + 26 places below that last place, c places above that top place.
  // In the first case its sum is the exact sum floored product by product to its last
  // place. In the second it holds only what the products lost in the first window, and the
  // whole units that they kept are the result when they are not zero and below 2^24, with the
  // lost part as the low part. More whole units are rounded, with the sign of the lost part
  // deciding a tie, and a lost part in its own zero band counts as zero.
  function automatic sop_model_t second_window(sop_model_t m, xf_bits_t a[], xf_bits_t b[],
                                               bit neg[], int unsigned win_w);
    /* verilator no_inline_task */
    exact_t p, unit_mask, second_sum, whole, lost_part, coarse, magnitude;
    int count_w, exp_lost_max, top, deep_gap, sum_w;
    bit deep, fraction, above, below;
    rounded_t rounded, whole_rounded;

    m.second = 1'b1;
    count_w = $clog2(a.size() + 1);
    deep_gap = count_w + int'(MantW) + 2;
    exp_lost_max = -1;
    unit_mask = (exact_t'(1) <<< m.unit_log2) - 1;
    whole = '0;
    foreach (a[i]) begin
      p = product(a[i], b[i], neg[i]);
      whole += truncate_units(p, m.unit_log2);
      if ((p & unit_mask) != 0 && exp_of(a[i]) + exp_of(b[i]) > exp_lost_max) begin
        exp_lost_max = exp_of(a[i]) + exp_of(b[i]);
      end
    end

    // Top place of a product field, counted from the first window's last place
    top  = int'(win_w) - 1 - (m.exp_max - exp_lost_max);
    deep = top < -deep_gap;
    if (deep) m.unit_second_log2 = m.unit_log2 + top + 1 + count_w - int'(win_w) - $clog2(a.size());
    else m.unit_second_log2 = m.unit_log2 + count_w - int'(win_w) - $clog2(a.size());

    // The parts lost in the first window, each below one of its units, are summed apart, so
    // that a second window below the model's scale can be shifted up without overflow.
    second_sum = deep ? '0 : whole <<< (m.unit_log2 - m.unit_second_log2);
    foreach (a[i]) begin
      p = product(a[i], b[i], neg[i]);
      lost_part = p - (truncate_units(p, m.unit_log2) <<< m.unit_log2);
      if (m.unit_second_log2 >= 0) begin
        unit_mask = (exact_t'(1) <<< m.unit_second_log2) - 1;
        second_sum += lost_part >>> m.unit_second_log2;
        if ((lost_part & unit_mask) != 0) m.lost_second++;
      end else begin
        second_sum += lost_part <<< -m.unit_second_log2;
      end
    end
    fraction = m.lost_second > 0;

    // A second sum that reaches past the first window's adder, whose width is win_w plus
    // clog2(n) + 1 bits, loses 25 low bits to the fraction flag, as in the operator. Dropped
    // bits count as one more lost product.
    sum_w = int'(win_w) + $clog2(a.size()) + 1;
    magnitude = floor_magnitude_of(second_sum, fraction);
    if (!deep && magnitude >= (exact_t'(1) <<< (sum_w - 1))) begin
      coarse = magnitude >>> (MantW + 1);
      if ((magnitude & ((exact_t'(1) <<< (MantW + 1)) - 1)) != 0) begin
        fraction = 1'b1;
        m.lost_second++;
      end
      second_sum = second_sum < 0 ? -coarse - exact_t'(fraction) : coarse;
      m.unit_second_log2 += int'(MantW) + 1;
    end

    // Whole units above a deep second window
    if (deep && magnitude_of(whole) >= (exact_t'(1) <<< MantW)) begin
      m.second = 1'b0;
      m.deep = 1'b1;
      above = !in_zero_band(second_sum, m.lost_second) && (second_sum < 0) == (whole < 0);
      below = !in_zero_band(second_sum, m.lost_second) && (second_sum < 0) != (whole < 0);
      if (below) begin
        rounded  = round_units(whole < 0, magnitude_of(whole), 1'b0, m.unit_log2, 1'b1);
        m.res    = rounded.value;
        m.res_lo = low_part(m.res, rounded, whole, 1'b0, m.unit_log2);
      end else begin
        if (above && whole < 0) whole -= 1;
        rounded  = round_window(whole, above, m.unit_log2);
        m.res    = rounded.value;
        m.res_lo = low_part(m.res, rounded, whole, above, m.unit_log2);
      end
      return m;
    end
    if (deep && whole != 0) begin
      m.whole = 1'b1;
      whole_rounded = round_units(whole < 0, magnitude_of(whole), 1'b0, m.unit_log2);
      m.res = whole_rounded.value;
      if (fp_is_zero(m.res)) begin
        m.res_lo = m.res;
      end else if (fp_is_inf(m.res)) begin
        m.res_lo = '0;
      end else if (in_zero_band(second_sum, m.lost_second)) begin
        m.res_lo = '0;
      end else begin
        rounded  = round_window(second_sum, fraction, m.unit_second_log2);
        m.res_lo = rounded.value;
      end
      return m;
    end

    if (in_zero_band(second_sum, m.lost_second)) begin
      m.res = '0;
      m.res_lo = '0;
      return m;
    end
    rounded = round_window(second_sum, fraction, m.unit_second_log2);
    m.res = rounded.value;
    m.res_lo = low_part(m.res, rounded, second_sum, fraction, m.unit_second_log2);
    return m;
  endfunction

endpackage
