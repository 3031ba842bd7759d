// Reference arithmetic for the geometry testbench: double-double sums, FP32 and xf rounding
package krl_geom_ref_pkg;

  localparam int unsigned FracW = 23;
  localparam int unsigned ExpBias = 127;
  localparam int unsigned DoubleFracW = 52;
  localparam int unsigned DoubleBias = 1023;
  localparam int unsigned LogFrac = 20;

  typedef struct {
    real hi;
    real lo;
  } dd_t;

  // FP32 bits to real, denormals read as zero
  function automatic real fp_to_real(logic [31:0] f);
    logic [63:0] bits;
    if (f[30:23] == 8'h00) return f[31] ? -0.0 : 0.0;
    bits = {f[31], 11'(int'(f[30:23]) - ExpBias + DoubleBias), f[22:0], 29'b0};
    return $bitstoreal(bits);
  endfunction

  // hi + lo rounded once to FP32, nearest even, tiny results flushed keeping the sign
  // Direction scaled by a power of two so that its largest component lies in [1, 2); a
  // component more than 126 binades below the largest counts as zero
  function automatic real dir_scaled(logic [2:0][31:0] dir, int axis);
    int exp_max;
    exp_max = 0;
    for (int k = 0; k < 3; k++) begin
      if (int'(dir[k][30:23]) > exp_max) exp_max = int'(dir[k][30:23]);
    end
    if (dir[axis][30:23] == 0 || exp_max - int'(dir[axis][30:23]) > 126) return 0.0;
    return fp_to_real(dir[axis]) * $pow(2.0, 127 - exp_max);
  endfunction

  // xf bits to real: the exponent and bias are those of a double
  function automatic real xf_to_real(logic [34:0] f);
    if (f[33:23] == 11'h000) return f[34] ? -0.0 : 0.0;
    return $bitstoreal({f[34], f[33:23], f[22:0], 29'b0});
  endfunction

  // FP32 bits to xf, exact, denormals read as zero
  function automatic logic [34:0] fp_to_xf(logic [31:0] f);
    if (f[30:23] == 8'h00) return {f[31], 34'h0};
    return {f[31], 11'(int'(f[30:23]) - ExpBias + DoubleBias), f[22:0]};
  endfunction

  // hi + lo rounded once to xf, nearest even, with the xf exponent limits
  function automatic logic [34:0] dd_to_xf(dd_t x);
    logic [63:0] bits;
    logic sign, guard, rest, up;
    int exponent;
    logic [23:0] frac;
    if (x.hi == 0.0) return 35'h0;
    bits = $realtobits(x.hi);
    sign = bits[63];
    exponent = int'(bits[62:52]) - DoubleBias;
    frac = {1'b0, bits[51:29]};
    guard = bits[28];
    rest = |bits[27:0];
    if (guard && !rest) begin
      if (x.lo == 0.0) up = frac[0];
      else up = (x.lo > 0.0) != sign;
    end else begin
      up = guard;
    end
    frac = frac + 24'(up);
    if (frac[23]) exponent++;
    if (exponent >= int'(DoubleBias)) return {sign, 11'h7ff, 23'h0};
    if (exponent <= -int'(DoubleBias)) return {sign, 34'h0};
    return {sign, 11'(exponent + DoubleBias), frac[22:0]};
  endfunction

  // hi + lo rounded once to FP32, nearest even, flushed below the normal range
  function automatic logic [31:0] dd_to_fp(dd_t x);
    logic [34:0] xf;
    int exponent;
    xf = dd_to_xf(x);
    exponent = int'(xf[33:23]) - DoubleBias;
    if (xf[33:23] == 11'h000 || exponent < 1 - int'(ExpBias)) return {xf[34], 31'h0};
    if (exponent > int'(ExpBias)) return {xf[34], 8'hff, 23'h0};
    return {xf[34], 8'(exponent + ExpBias), xf[22:0]};
  endfunction

  function automatic logic [34:0] real_to_xf(real x);
    dd_t d;
    d.hi = x;
    d.lo = 0.0;
    return dd_to_xf(d);
  endfunction

  // xf unit in the last place at the magnitude of x
  function automatic real xf_ulp_of(real x);
    logic [63:0] bits;
    bits = $realtobits(x);
    return $pow(2.0, int'(bits[62:52]) - int'(DoubleBias) - int'(FracW));
  endfunction

  // Error of an xf result against hi + lo, in units of the xf ulp of the exact value
  function automatic real xf_ulp_error(logic [34:0] got, dd_t x);
    real diff;
    if (x.hi == 0.0) return xf_to_real(got) == 0.0 ? 0.0 : 1.0e9;
    diff = (xf_to_real(got) - x.hi) - x.lo;
    return abs_real(diff) / xf_ulp_of(x.hi);
  endfunction

  function automatic logic [31:0] real_to_fp(real x);
    dd_t d;
    d.hi = x;
    d.lo = 0.0;
    return dd_to_fp(d);
  endfunction

  function automatic dd_t two_sum(real a, real b);
    dd_t r;
    real bb;
    r.hi = a + b;
    bb   = r.hi - a;
    r.lo = (a - (r.hi - bb)) + (b - bb);
    return r;
  endfunction

  function automatic dd_t fast_two_sum(real a, real b);
    dd_t r;
    r.hi = a + b;
    r.lo = b - (r.hi - a);
    return r;
  endfunction

  function automatic dd_t two_prod(real a, real b);
    dd_t r;
    real split, ah, al, bh, bl, t;
    split = 134217729.0;  // 2^27 + 1
    t = split * a;
    ah = t - (t - a);
    al = a - ah;
    t = split * b;
    bh = t - (t - b);
    bl = b - bh;
    r.hi = a * b;
    r.lo = ((ah * bh - r.hi) + ah * bl + al * bh) + al * bl;
    return r;
  endfunction

  function automatic dd_t dd_add(dd_t x, dd_t y);
    dd_t s, t;
    s = two_sum(x.hi, y.hi);
    t = two_sum(x.lo, y.lo);
    s.lo += t.hi;
    s = fast_two_sum(s.hi, s.lo);
    s.lo += t.lo;
    return fast_two_sum(s.hi, s.lo);
  endfunction

  function automatic dd_t dd_neg(dd_t x);
    dd_t r;
    r.hi = -x.hi;
    r.lo = -x.lo;
    return r;
  endfunction

  function automatic dd_t dd_mul(dd_t x, dd_t y);
    dd_t p;
    p = two_prod(x.hi, y.hi);
    p.lo += x.hi * y.lo + x.lo * y.hi + x.lo * y.lo;
    return fast_two_sum(p.hi, p.lo);
  endfunction

  function automatic dd_t dd_of(real x);
    dd_t r;
    r.hi = x;
    r.lo = 0.0;
    return r;
  endfunction

  function automatic real abs_real(real x);
    return x < 0.0 ? -x : x;
  endfunction

  function automatic real max_real(real a, real b);
    return a > b ? a : b;
  endfunction

  function automatic real log2_real(real x);
    return $ln(abs_real(x)) / $ln(2.0);
  endfunction

  // FP32 unit in the last place at the magnitude of x
  function automatic real ulp_of(real x);
    logic [63:0] bits;
    int exponent;
    bits = $realtobits(x);
    exponent = int'(bits[62:52]) - DoubleBias;
    if (exponent < 1 - int'(ExpBias)) exponent = 1 - ExpBias;
    return $pow(2.0, exponent - int'(FracW));
  endfunction

  // Error of an FP32 result against hi + lo, in units of the FP32 ulp of the exact value
  function automatic real ulp_error(logic [31:0] got, dd_t x);
    real diff;
    if (x.hi == 0.0) return fp_to_real(got) == 0.0 ? 0.0 : 1.0e9;
    diff = (fp_to_real(got) - x.hi) - x.lo;
    return abs_real(diff) / ulp_of(x.hi);
  endfunction

  function automatic logic [31:0] rand_fp(int exp_min, int exp_max);
    int exponent;
    exponent = exp_min + int'($urandom_range(0, exp_max - exp_min));
    return {1'($urandom), 8'(exponent + ExpBias), 23'($urandom)};
  endfunction

  // Exact product sum of FP32 operand lists
  function automatic dd_t sum_products(logic [31:0] a[], logic [31:0] b[], bit neg[]);
    dd_t acc, p;
    acc = dd_of(0.0);
    foreach (a[i]) begin
      p = two_prod(fp_to_real(a[i]), fp_to_real(b[i]));
      if (neg[i]) p = dd_neg(p);
      acc = dd_add(acc, p);
    end
    return acc;
  endfunction

endpackage
