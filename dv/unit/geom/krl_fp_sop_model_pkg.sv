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
  // even. Sticky means the true magnitude lies strictly inside the next unit. A magnitude
  // that needs fewer than 24 bits is kept as it is, so a sticky unit is then dropped.
  function automatic rounded_t round_units(bit sign, exact_t magnitude, bit sticky, int unit_log2);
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
      up    = guard && (rest != 0 || sticky || mant[0]);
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
  // bits, a window sum from -(k - 1) units up to 0 returns zero, and so do 0 and -1 for any k.
  function automatic sop_model_t sop_model(xf_bits_t a[], xf_bits_t b[], bit neg[],
                                           int unsigned win_w);
    /* verilator no_inline_task */
    sop_model_t m;
    exact_t p, unit_mask, whole_low;
    int exp_max;
    rounded_t rounded, exact_rounded, low;
    bit fraction;

    m.exact = '0;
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
    if (m.window_sum == 0 || (fraction && m.window_sum < 0
        && m.window_sum >= -exact_t'(m.lost > 2 ? m.lost - 1 : 1))) begin
      m.res = '0;
      m.res_lo = '0;
      return m;
    end
    rounded = round_window(m.window_sum, fraction, m.unit_log2);
    m.res = rounded.value;
    m.res_lo = low_part(m.res, rounded, m.window_sum, fraction, m.unit_log2);
    return m;
  endfunction

endpackage
