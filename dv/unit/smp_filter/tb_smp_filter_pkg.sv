// Expected channel values of the sampler's filter, from the sums' definitions
package tb_smp_filter_pkg;

  localparam int unsigned SumScaleLog2 = 24;
  localparam longint LinearScale = 65536;
  localparam longint UnormScale = 255;
  localparam int unsigned FracW = 23;
  localparam int unsigned Bias = 127;

  function automatic int unsigned bit_length(longint unsigned value);
    int unsigned length;
    length = 0;
    while (value != 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  // Round a positive integer m times 2^scale_exp to FP32, with sticky for a nonzero tail below m
  function automatic bit [31:0] round_integer(longint unsigned m, int scale_exp, bit tail);
    int unsigned length;
    int unsigned drop;
    longint unsigned mant;
    bit guard;
    bit sticky;
    int exponent;
    if (m == 0) return 32'h0;
    length = bit_length(m);
    if (length <= FracW + 1) begin
      if (tail) $fatal(1, "round_integer: tail below a short mantissa");
      mant   = m << (FracW + 1 - length);
      guard  = 1'b0;
      sticky = 1'b0;
    end else begin
      drop   = length - (FracW + 1);
      mant   = m >> drop;
      guard  = m[drop-1];
      sticky = tail || (drop > 1 && (m & ((64'd1 << (drop - 1)) - 1)) != 0);
    end
    exponent = int'(length) - 1 + scale_exp;
    if (guard && (sticky || mant[0])) mant++;
    if (mant >> (FracW + 1) != 0) begin
      mant >>= 1;
      exponent++;
    end
    if (exponent + int'(Bias) <= 0 || exponent + int'(Bias) >= 255) begin
      $fatal(1, "round_integer: exponent %0d out of range", exponent);
    end
    return {1'b0, 8'(exponent + int'(Bias)), mant[FracW-1:0]};
  endfunction

  // Exact: A / (2^24 * 2^n * C) by integer division with a remainder
  function automatic bit [31:0] expected_exact(longint unsigned sum, bit linear, int unsigned n);
    int unsigned shift;
    longint unsigned scaled;
    if (sum == 0) return 32'h0;
    if (linear) return round_integer(sum, -int'(SumScaleLog2 + n + 16), 1'b0);
    // Enough quotient bits for a mantissa and its guard bit, whatever the size of A
    shift  = bit_length(sum) >= 34 ? 0 : 34 - bit_length(sum);
    scaled = sum << shift;
    return round_integer(
        scaled / UnormScale, -int'(SumScaleLog2 + n + shift), scaled % UnormScale != 0
    );
  endfunction

  // Round a positive double to FP32, nearest even, from its bit fields
  function automatic bit [31:0] real_to_fp32(real value);
    bit [63:0] bits;
    int exponent;
    longint unsigned mant;
    bit guard;
    bit sticky;
    if (value == 0.0) return 32'h0;
    bits = $realtobits(value);
    if (bits[63] || bits[62:52] == 0) $fatal(1, "real_to_fp32: %g not positive normal", value);
    exponent = int'(bits[62:52]) - 1023;
    mant = {12'h001, bits[51:0]} >> 29;
    guard = bits[28];
    sticky = bits[27:0] != 0;
    if (guard && (sticky || mant[0])) mant++;
    if (mant >> 24 != 0) begin
      mant >>= 1;
      exponent++;
    end
    return {1'b0, 8'(exponent + int'(Bias)), mant[FracW-1:0]};
  endfunction

  // Real arithmetic: the double quotient is never near enough an FP32 tie to round twice wrongly,
  // because A / 255 is at least 2^-33 relative away from every 25-bit number it does not equal.
  function automatic bit [31:0] expected_real(longint unsigned sum, bit linear, int unsigned n);
    real scale;
    scale = (2.0 ** (SumScaleLog2 + n)) * (linear ? real'(LinearScale) : real'(UnormScale));
    return real_to_fp32(real'(sum) / scale);
  endfunction

  // Both ways must agree
  function automatic bit [31:0] expected_value(longint unsigned sum, bit linear, int unsigned n);
    bit [31:0] exact;
    bit [31:0] by_real;
    exact   = expected_exact(sum, linear, n);
    by_real = expected_real(sum, linear, n);
    if (exact != by_real) begin
      $fatal(1, "expected_value: A %0d linear %0d n %0d exact %h real %h", sum, linear, n, exact,
             by_real);
    end
    return exact;
  endfunction

  // sRGB decode, E[c] = round(65536 L(c / 255)), in real arithmetic
  function automatic int unsigned srgb_entry(int unsigned code);
    real x;
    real y;
    real scaled;
    x = real'(code) / 255.0;
    if (x <= 0.04045) y = x / 12.92;
    else y = ((x + 0.055) / 1.055) ** 2.4;
    scaled = 65536.0 * y;
    if (scaled - $floor(scaled) > 0.5 - 1.0e-6 && scaled - $floor(scaled) < 0.5 + 1.0e-6) begin
      $fatal(1, "srgb_entry: code %0d lies at a tie", code);
    end
    return int'($floor(scaled + 0.5));
  endfunction

endpackage
