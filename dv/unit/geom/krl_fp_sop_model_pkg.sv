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
    int exp_max;
    int tiers;
    int cancelled_tiers;
    xf_bits_t res;
    xf_bits_t res_lo;
    xf_bits_t res_tail;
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

  // Round a magnitude at the model scale to xf, nearest even, and keep the rounded magnitude
  function automatic rounded_t round_units(bit sign, exact_t magnitude);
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
      up    = guard && (rest != 0 || mant[0]);
      mant += exact_t'(up);
      if (mant[MantW]) begin
        mant = mant >> 1;
        length++;
      end
      r.magnitude = mant << (length - MantW);
    end
    exponent = length - 1 - ScaleLog2 + int'(Bias);
    if (exponent >= ExpTop) r.value = {sign, ExpW'(ExpTop), FracW'(0)};
    else if (exponent <= 0) r.value = {sign, (XfW - 1)'(0)};
    else r.value = {sign, ExpW'(exponent), mant[FracW-1:0]};
    return r;
  endfunction

  function automatic exact_t magnitude_of(exact_t x);
    return x < 0 ? -x : x;
  endfunction

  function automatic bit fp_is_zero(xf_bits_t x);
    return exp_of(x) == 0;
  endfunction

  function automatic bit fp_is_inf(xf_bits_t x);
    return exp_of(x) == ExpTop;
  endfunction

  // Low part of a result: the exact sum minus the result, rounded once
  function automatic xf_bits_t low_part(xf_bits_t res, rounded_t rounded, exact_t exact);
    /* verilator no_inline_task */
    exact_t   residual;
    rounded_t low;
    if (fp_is_zero(res)) return res;
    if (fp_is_inf(res)) return '0;
    residual = exact - (res[XfW-1] ? -rounded.magnitude : rounded.magnitude);
    if (residual == 0) return '0;
    low = round_units(residual < 0, magnitude_of(residual));
    return low.value;
  endfunction

  // A magnitude rounded to nearest even at the given number of significant bits, unflushed
  function automatic exact_t round_bits(exact_t magnitude, int bits);
    /* verilator no_inline_task */
    int length;
    exact_t mant, rest;
    bit guard;
    length = bit_length(magnitude);
    if (length <= bits) return magnitude;
    mant  = magnitude >> (length - bits);
    guard = magnitude[length-bits-1];
    rest  = magnitude & ((exact_t'(1) << (length - bits - 1)) - 1);
    if (guard && (rest != 0 || mant[0])) mant += 1;
    return mant << (length - bits);
  endfunction

  // Tail of a result: the residual rounded to 48 bits, less the low part before any flush. A
  // zero or infinite result passes its low part.
  function automatic xf_bits_t tail_part(xf_bits_t res, xf_bits_t res_lo, rounded_t rounded,
                                         exact_t exact);
    /* verilator no_inline_task */
    exact_t residual, low, wide, tail;
    if (fp_is_zero(res) || fp_is_inf(res)) return res_lo;
    residual = exact - (res[XfW-1] ? -rounded.magnitude : rounded.magnitude);
    if (residual == 0) return '0;
    low  = round_bits(magnitude_of(residual), MantW);
    wide = round_bits(magnitude_of(residual), 2 * MantW);
    tail = wide - low;
    if (tail == 0) return '0;
    return round_units((residual < 0) ^ (tail < 0), magnitude_of(tail)).value;
  endfunction

  // Tiers of products, for the statistics only. Taken from the largest exponent sum down, a
  // product starts a new tier when its top place lies below every place of the products ahead
  // of it. A cancelled tier is one whose exact sum is zero, counted above the first tier that
  // is not.
  function automatic void count_tiers(xf_bits_t a[], xf_bits_t b[], bit neg[], output int tiers,
                                      output int cancelled);
    /* verilator no_inline_task */
    int order[$];
    int exps [$];
    int lowest, e;
    exact_t tier_sum;
    bit found;
    tiers = 0;
    cancelled = 0;
    foreach (a[i]) begin
      if (!is_zero_operand(a[i]) && !is_zero_operand(b[i])) begin
        order.push_back(i);
        exps.push_back(exp_of(a[i]) + exp_of(b[i]));
      end
    end
    // Selection sort, largest exponent sum first
    for (int i = 0; i < order.size(); i++) begin
      for (int j = i + 1; j < order.size(); j++) begin
        if (exps[j] > exps[i]) begin
          e = exps[i];
          exps[i] = exps[j];
          exps[j] = e;
          e = order[i];
          order[i] = order[j];
          order[j] = e;
        end
      end
    end
    found = 1'b0;
    tier_sum = '0;
    lowest = 0;
    for (int i = 0; i < order.size(); i++) begin
      // Places counted in bits below the top place of the first product
      if (i == 0 || exps[0] - exps[i] > lowest) begin
        if (i > 0 && !found) begin
          if (tier_sum == 0) cancelled++;
          else found = 1'b1;
        end
        tiers++;
        tier_sum = '0;
      end
      tier_sum += product(a[order[i]], b[order[i]], neg[order[i]]);
      if (exps[0] - exps[i] + 47 > lowest) lowest = exps[0] - exps[i] + 47;
    end
  endfunction

  // Model of the operator: the exact sum rounded once to nearest even, flushed below 2^-1022 to
  // a zero of its sign and saturated at 2^1024, with an exact zero as +0. The low part is the
  // exact residual rounded once, a zero or flushed result's own zero, and +0 for an infinite
  // result. The tail is that of tail_part.
  function automatic sop_model_t sop_model(xf_bits_t a[], xf_bits_t b[], bit neg[]);
    /* verilator no_inline_task */
    sop_model_t m;
    rounded_t   rounded;
    m.exact   = '0;
    m.exp_max = -1;
    foreach (a[i]) begin
      m.exact += product(a[i], b[i], neg[i]);
      if (!is_zero_operand(a[i]) && !is_zero_operand(b[i])) begin
        if (exp_of(a[i]) + exp_of(b[i]) > m.exp_max) m.exp_max = exp_of(a[i]) + exp_of(b[i]);
      end
    end
    count_tiers(a, b, neg, m.tiers, m.cancelled_tiers);
    if (m.exact == 0) begin
      m.res = '0;
      m.res_lo = '0;
      m.res_tail = '0;
      return m;
    end
    rounded = round_units(m.exact < 0, magnitude_of(m.exact));
    m.res = rounded.value;
    m.res_lo = low_part(m.res, rounded, m.exact);
    m.res_tail = tail_part(m.res, m.res_lo, rounded, m.exact);
    return m;
  endfunction

endpackage
