// Operator testbench of krl_fp_sop against the exact wide-integer model
module tb_krl_fp_sop;
  import krl_fp_sop_model_pkg::*;

  localparam int unsigned NumSets = 20;
  localparam int unsigned SopLat = 6;
  localparam longint unsigned NumCycles = 40000;
  // Sets 0, 1, 3 to 7, 9 and 16 to 18 are the ones that the design instantiates, and the
  // others other sizes.
  localparam int unsigned SetTerms[20] = '{
      2,
      3,
      4,
      3,
      5,
      8,
      9,
      9,
      6,
      6,
      1,
      11,
      7,
      10,
      8,
      2,
      4,
      6,
      12,
      5
  };
  localparam int SetWin[20] = '{
      56,
      64,
      96,
      96,
      96,
      96,
      48,
      96,
      96,
      96,
      48,
      48,
      50,
      88,
      96,
      96,
      72,
      72,
      96,
      120
  };
  localparam bit SetPowerOfTwo[20] = '{0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0};
  localparam bit SetHasLow[20] = '{0, 0, 1, 0, 0, 0, 0, 1, 1, 0, 1, 1, 1, 1, 1, 1, 1, 1, 0, 1};
  localparam bit SetHasTail[20] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 0, 1};

  // Two equal edges of a huge triangle whose third vertex is tiny, as FP32 words
  localparam logic [2:0][31:0] NearVertex = {32'hb548f5c3, 32'hb5f70a3d, 32'h358e147b};
  localparam logic [2:0][31:0] FarVertex = {32'hced26e98, 32'hcec0e560, 32'hceaf5c29};

  // A hit whose cross-product components cancel in the window of every component, with
  // the exact values about 2^142 below it, and the triangle (2^-110, 0, 0), (2^80, 2^80, 0),
  // (2^81, 2^81, 0), whose c is (0, 0, -2^-30)
  localparam logic [2:0][31:0] DeepVertex0 = {32'hc8f8fe5d, 32'h78837328, 32'hff2aed5b};
  localparam logic [2:0][31:0] DeepVertex1 = {32'h019830d4, 32'hc6dea4d1, 32'h811c24b1};
  localparam logic [2:0][31:0] DeepVertex2 = {32'h8004ca05, 32'hbed2c04b, 32'h3af955f5};
  localparam logic [2:0][31:0] PowerVertex0 = {32'h0, 32'h0, 32'h08800000};
  localparam logic [2:0][31:0] PowerVertex1 = {32'h0, 32'h67800000, 32'h67800000};
  localparam logic [2:0][31:0] PowerVertex2 = {32'h0, 32'h68000000, 32'h68000000};

  // Thin triangles (2^-100, 2^-46, 0), (2^45, 2^45, 0), (2^46, 2^46, 0) and the same with
  // 2^-45, whose c_z leaves a deep first sum of a few units outside the zero band
  localparam logic [2:0][31:0] ThinVertex0[2] = '{
      {32'h0, 32'h28800000, 32'h0d800000},
      {32'h0, 32'h29000000, 32'h0d800000}
  };
  localparam logic [2:0][31:0] ThinVertex1 = {32'h0, 32'h56000000, 32'h56000000};
  localparam logic [2:0][31:0] ThinVertex2 = {32'h0, 32'h56800000, 32'h56800000};

  // UV triples (u0, v0, u1, v1, u2, v2 from index 0) whose A_uv leaves a first sum of a few
  // units to well below 2^27 units, outside the zero band
  localparam int NumAreas = 10;
  localparam logic [5:0][31:0] AreaUv[NumAreas] = '{
      {32'ha2fb144c, 32'hc2515f3a, 32'h0ebac650, 32'h225fd055, 32'h67a9d4e4, 32'hefbd806c},
      {32'h0320df72, 32'h24c746f6, 32'h040d7cd6, 32'haf7edf8b, 32'h7aa8d5a3, 32'h5d126ca1},
      {32'h091892ad, 32'h03dbbac2, 32'h4e2f1e8f, 32'h48c871c5, 32'hfc27a005, 32'h7d997d20},
      {32'hb2c851c9, 32'h0db7de75, 32'hb3bfa92e, 32'hcb764740, 32'h65e85425, 32'h7a23b885},
      {32'h3920b70c, 32'h17ec5690, 32'h22466203, 32'h2641dfae, 32'he757b98b, 32'hff117425},
      {32'h35b01d04, 32'hc8b0d219, 32'h86f7a23f, 32'h87e77c38, 32'hf9bb6905, 32'hf6267632},
      {32'h9c466f9e, 32'hc872a2b2, 32'h10bc5002, 32'hc39a74a1, 32'he646eaba, 32'hf6916d54},
      {32'h180a1c77, 32'h14e27966, 32'h0a444f9e, 32'h1d485f2b, 32'h45882917, 32'h5d1d2d1f},
      {32'h2ed89e6d, 32'ha50c978e, 32'h937ecb0f, 32'h0fcf41e3, 32'hddddf87c, 32'he0586842},
      {32'h2d29687d, 32'h45a69118, 32'h981c7d59, 32'h34f6a802, 32'h7f73ef1f, 32'hf4164a6a}
  };

  logic clk = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always_ff @(posedge clk) cycle <= cycle + 1;

  int max_shown = 30;

  task automatic fail(string what);
    errors++;
    if (errors <= max_shown) $display("FAIL at cycle %0d: %s", cycle, what);
  endtask

  function automatic string hex_list(xf_bits_t x[]);
    string s = "";
    foreach (x[i]) s = {s, $sformatf(" %h", x[i])};
    return s;
  endfunction

  typedef struct {
    xf_bits_t a[];
    xf_bits_t b[];
    bit neg[];
    int kind;
    sop_model_t model;
  } vector_t;

  // Operands
  function automatic xf_bits_t make_fp(bit sign, int exponent, logic [22:0] frac);
    /* verilator no_inline_task */
    if (exponent < 1 - int'(Bias)) return {sign, (XfW - 1)'(0)};
    if (exponent > int'(Bias)) exponent = int'(Bias);
    return {sign, ExpW'(exponent + int'(Bias)), frac};
  endfunction

  function automatic xf_bits_t rand_fp(int exp_min, int exp_max);
    /* verilator no_inline_task */
    return make_fp(
        1'($urandom), exp_min + int'($urandom_range(0, exp_max - exp_min)), 23'($urandom)
    );
  endfunction

  // Few fraction bits now and then, so that products end inside the window more often
  function automatic xf_bits_t rand_operand(int exp_min, int exp_max);
    /* verilator no_inline_task */
    xf_bits_t x;
    x = rand_fp(exp_min, exp_max);
    if ($urandom_range(0, 3) == 0) x[22:0] = x[22:0] & ~23'((1 << $urandom_range(0, 23)) - 1);
    return x;
  endfunction

  // A value of the model scale split into products a * 2^k, the largest part first, with
  // the number of terms used and the part of the value that did not fit
  function automatic vector_t split_value(vector_t v, exact_t value, int first, int last,
                                          output int used, output exact_t remainder);
    /* verilator no_inline_task */
    int length, lead, scale;
    exact_t magnitude, part, mant;
    bit sign;
    used = 0;
    remainder = value;
    for (int i = first; i <= last && remainder != 0; i++) begin
      sign = remainder < 0;
      magnitude = sign ? -remainder : remainder;
      length = bit_length(magnitude);
      mant = length > 24 ? magnitude >> (length - 24) : magnitude << (24 - length);
      part = length > 24 ? mant << (length - 24) : magnitude;
      lead = length - 1 - ScaleLog2;
      scale = lead / 2;
      if (scale < 1 - int'(Bias) || lead - scale < 1 - int'(Bias)) return v;
      v.a[i]   = make_fp(sign, lead - scale, mant[22:0]);
      v.b[i]   = make_fp(1'b0, scale, 23'h0);
      v.neg[i] = 1'b0;
      remainder -= sign ? -part : part;
      used++;
    end
    return v;
  endfunction

  // Exact high and low parts of a - b
  function automatic void two_diff_exact(xf_bits_t a, xf_bits_t b, output xf_bits_t hi,
                                         output xf_bits_t lo);
    /* verilator no_inline_task */
    xf_bits_t ops_a[], ops_b[];
    bit ops_neg[];
    sop_model_t m;
    ops_a = '{a, b};
    ops_b = '{One, One};
    ops_neg = '{1'b0, 1'b1};
    m = sop_model(ops_a, ops_b, ops_neg);
    hi = m.res;
    lo = m.res_lo;
  endfunction

  // Cross-product component from high and low edge pairs: p q - r s over all four parts,
  // with the rounded result subtracted as a ninth term when low is set
  // The pairs are unpacked, because Verilator leaves a neighbour's bit above an element of a
  // packed array of 35-bit values when it is read into an assignment pattern.
  function automatic vector_t cross_component(vector_t v, xf_bits_t p[2], xf_bits_t q[2],
                                              xf_bits_t r[2], xf_bits_t s[2], bit low);
    /* verilator no_inline_task */
    xf_bits_t eight_a[], eight_b[];
    bit eight_neg[];
    sop_model_t m;
    eight_a   = '{p[1], p[1], p[0], p[0], r[1], r[1], r[0], r[0]};
    eight_b   = '{q[1], q[0], q[1], q[0], s[1], s[0], s[1], s[0]};
    eight_neg = '{0, 0, 0, 0, 1, 1, 1, 1};
    for (int i = 0; i < 8; i++) begin
      v.a[i]   = eight_a[i];
      v.b[i]   = eight_b[i];
      v.neg[i] = eight_neg[i];
    end
    if (low) begin
      m = sop_model(eight_a, eight_b, eight_neg);
      v.a[8] = m.res;
      v.b[8] = One;
      v.neg[8] = 1'b1;
    end
    return v;
  endfunction

  // Triangle with p1 = p2 or nearly so, far above a tiny vertex p0
  function automatic vector_t cross_case(vector_t v, bit fixed_triangle, bit low);
    /* verilator no_inline_task */
    xf_bits_t near_vertex[3], far_first[3], far_second[3];
    xf_bits_t e1[3][2], e2[3][2];
    int axis, scale;
    if (fixed_triangle) begin
      for (int k = 0; k < 3; k++) begin
        near_vertex[k] = krl_pkg::xf_from_fp32(NearVertex[k]);
        far_first[k]   = krl_pkg::xf_from_fp32(FarVertex[k]);
      end
    end else begin
      // Up to 2^500, so that the products of the edges come near the top of the range
      scale = $urandom_range(0, 1) == 1 ? $urandom_range(10, 80) : $urandom_range(80, 480);
      for (int k = 0; k < 3; k++) begin
        near_vertex[k] = rand_fp(-scale - 20, -scale + 5);
        far_first[k]   = rand_fp(scale - 5, scale + 20);
      end
    end
    far_second = far_first;
    if (!fixed_triangle && $urandom_range(0, 3) == 0) begin
      far_second[$urandom_range(0, 2)] ^= XfW'(1 << $urandom_range(0, 3));
    end
    for (int k = 0; k < 3; k++) begin
      two_diff_exact(far_first[k], near_vertex[k], e1[k][1], e1[k][0]);
      two_diff_exact(far_second[k], near_vertex[k], e2[k][1], e2[k][0]);
    end
    axis = $urandom_range(0, 2);
    return cross_component(v, e1[(axis+1)%3], e2[(axis+2)%3], e1[(axis+2)%3], e2[(axis+1)%3], low);
  endfunction

  // A_uv = du1 dv2 - du2 dv1 of a UV triple
  function automatic vector_t area_case(vector_t v, logic [5:0][31:0] uv);
    /* verilator no_inline_task */
    xf_bits_t du1[2], dv1[2], du2[2], dv2[2];
    two_diff_exact(krl_pkg::xf_from_fp32(uv[2]), krl_pkg::xf_from_fp32(uv[0]), du1[1], du1[0]);
    two_diff_exact(krl_pkg::xf_from_fp32(uv[3]), krl_pkg::xf_from_fp32(uv[1]), dv1[1], dv1[0]);
    two_diff_exact(krl_pkg::xf_from_fp32(uv[4]), krl_pkg::xf_from_fp32(uv[0]), du2[1], du2[0]);
    two_diff_exact(krl_pkg::xf_from_fp32(uv[5]), krl_pkg::xf_from_fp32(uv[1]), dv2[1], dv2[0]);
    return cross_component(v, du1, dv2, du2, dv1, 1'b0);
  endfunction

  // One component of the cross product of a given triangle's edges
  function automatic vector_t triangle_case(vector_t v, logic [2:0][31:0] p0, logic [2:0][31:0] p1,
                                            logic [2:0][31:0] p2, int axis, bit low);
    /* verilator no_inline_task */
    xf_bits_t e1[3][2], e2[3][2];
    for (int k = 0; k < 3; k++) begin
      two_diff_exact(krl_pkg::xf_from_fp32(p1[k]), krl_pkg::xf_from_fp32(p0[k]), e1[k][1],
                     e1[k][0]);
      two_diff_exact(krl_pkg::xf_from_fp32(p2[k]), krl_pkg::xf_from_fp32(p0[k]), e2[k][1],
                     e2[k][0]);
    end
    return cross_component(v, e1[(axis+1)%3], e2[(axis+2)%3], e1[(axis+2)%3], e2[(axis+1)%3], low);
  endfunction

  function automatic vector_t empty_vector(int terms);
    /* verilator no_inline_task */
    vector_t v;
    v.a = new[terms];
    v.b = new[terms];
    v.neg = new[terms];
    v.kind = -1;
    for (int i = 0; i < terms; i++) begin
      v.a[i]   = '0;
      v.b[i]   = One;
      v.neg[i] = 1'b0;
    end
    return v;
  endfunction

  // Directed lists. A large pair L - L near 2^60 comes first, and u = 2^(62 - WinW) is a
  // reference place under it, from the set's window width, across and below which the small
  // products that follow lie. Index 0 to 5 are cross products of two equal edges, 6 to 13 the
  // small groups, 14 to 18 the ends of the exponent range, 19 to 27 the cross products of two
  // triangles whose high parts cancel, and from 28 on products at many depths under L - L,
  // alone, in pairs and under whole units near u, then the UV areas, c_z of the thin
  // triangles, two small products that pass a rounding midpoint together, the triangles of
  // three cancelling tiers and the rounding ties broken far below. A list that does not fit
  // the set comes back with kind -1.
  localparam int NumDepths = 14;
  localparam int Depths[NumDepths] = '{1, 2, 20, 28, 29, 30, 31, 32, 40, 60, 100, 200, 500, 1500};
  localparam int DepthBase = 28;
  localparam int AreaBase = DepthBase + 2 * NumDepths + 3;
  localparam int ThinBase = AreaBase + NumAreas;
  localparam int HmBase = ThinBase + 3;
  localparam int TieBase = HmBase + 72;
  localparam int unsigned NumDirected = TieBase + 10;

  // Triangles (-H, -H), (3m, 2m), (2m, m) in the plane z = 0 or x = 0, whose cross-product
  // component -m^2 is left when the products of the high edge parts cancel and those of high
  // and low parts cancel too, at H = 2^PairH and m = 2^PairM
  localparam int NumPairs = 9;
  localparam int PairH[NumPairs] = '{127, 127, 127, 120, 120, 110, 110, 100, 100};
  localparam int PairM[NumPairs] = '{0, -8, -20, -6, -16, -16, -24, -26, -30};

  function automatic logic [31:0] fp32_of(bit sign, int exponent, logic [22:0] frac);
    return {sign, 8'(exponent + 127), frac};
  endfunction

  // Index bits from the bottom: pair (0 to 8), plane, sign flip, low part subtracted
  function automatic vector_t hm_case(vector_t v, int index);
    /* verilator no_inline_task */
    logic [2:0][31:0] p[3];
    logic [31:0] coord[3][2];
    int pair, h, m, first;
    bit plane, flip, low;
    pair     = index % NumPairs;
    plane    = 1'((index / NumPairs) % 2);
    flip     = 1'((index / NumPairs / 2) % 2);
    low      = 1'(index / NumPairs / 4);
    h        = PairH[pair];
    m        = PairM[pair];
    coord[0] = '{fp32_of(1'b1, h, 23'h0), fp32_of(1'b1, h, 23'h0)};
    coord[1] = '{fp32_of(1'b0, m + 1, 23'h40_0000), fp32_of(1'b0, m + 1, 23'h0)};
    coord[2] = '{fp32_of(1'b0, m + 1, 23'h0), fp32_of(1'b0, m, 23'h0)};
    first    = plane ? 1 : 0;
    for (int k = 0; k < 3; k++) begin
      p[k] = '0;
      p[k][first] = coord[k][0];
      p[k][first+1] = coord[k][1];
      for (int c = 0; c < 3; c++) p[k][c][31] ^= flip;
    end
    return triangle_case(v, p[0], p[1], p[2], plane ? 0 : 2, low);
  endfunction

  // Exact rounding ties broken far below: a cancelled pair at 2^300, a value halfway between
  // two results at 2^0, now and then a cancelled pair at 2^-200, and a product near 2^-600 of
  // either sign. The last two lists tie the residual instead, at 2^-300 under a result of 1.
  function automatic vector_t tie_case(vector_t v, int index);
    /* verilator no_inline_task */
    int k;
    bit tiny_sign, middle, odd;
    v = set_product(v, 0, 1'b0, 300, 23'h01_2345);
    v = set_product(v, 1, 1'b1, 300, 23'h01_2345);
    if (index >= 8) begin
      v = set_product(v, 2, 1'b0, 0, 23'h0);
      v = set_product(v, 3, 1'b0, -100, 23'h65_4321);
      v = set_product(v, 4, 1'b1, -100, 23'h65_4321);
      v = set_product(v, 5, 1'b0, -300, 23'h0);
      v = set_product(v, 6, 1'b0, -324, 23'h0);
      v = set_product(v, 7, index == 9, -700, 23'h2a_aaaa);
      return v;
    end
    tiny_sign = index[0];
    middle = index[1];
    odd = index[2];
    v = set_product(v, 2, 1'b0, 0, odd ? 23'h1 : 23'h0);
    v = set_product(v, 3, 1'b0, -24, 23'h0);
    k = 4;
    if (middle) begin
      v = set_product(v, 4, 1'b0, -200, 23'h65_4321);
      v = set_product(v, 5, 1'b1, -200, 23'h65_4321);
      k = 6;
    end
    v = set_product(v, k, tiny_sign, -600, 23'h2a_aaaa);
    return v;
  endfunction

  // A product of about 2^exponent with the given fraction, split over a and b
  function automatic vector_t set_product(vector_t v, int i, bit sign, int exponent,
                                          logic [22:0] frac);
    /* verilator no_inline_task */
    v.a[i] = make_fp(sign, exponent / 2, frac);
    v.b[i] = make_fp(1'b0, exponent - exponent / 2, 23'h0);
    return v;
  endfunction

  function automatic vector_t directed_vector(int terms, int unsigned win_w, int index);
    /* verilator no_inline_task */
    vector_t v;
    int unit;
    v = empty_vector(terms);
    unit = 62 - int'(win_w);
    if (index < 6) begin
      if (terms < 8 || (index >= 3 && terms < 9)) return v;
      v = cross_case(v, 1'b1, index >= 3);
      v.kind = 100 + index;
      return v;
    end
    if (index >= 19 && index < DepthBase) begin
      if (terms < 8 || ((index >= 22 && index < 25 || index == 26) && terms < 9)) return v;
      if (index < 25) begin
        v = triangle_case(v, DeepVertex0, DeepVertex1, DeepVertex2, (index - 19) % 3, index >= 22);
      end else begin
        v = triangle_case(v, PowerVertex0, PowerVertex1, PowerVertex2, index == 27 ? 0 : 2,
                          index == 26);
      end
      v.kind = 100 + index;
      return v;
    end
    if (index >= TieBase) begin
      if (terms < (index >= TieBase + 8 ? 8 : index - TieBase >= 2 && index - TieBase < 4
          || index - TieBase >= 6 ? 7 : 5)) begin
        return v;
      end
      v = tie_case(v, index - TieBase);
      v.kind = 100 + index;
      return v;
    end
    if (index >= HmBase) begin
      if (terms < (index - HmBase >= 36 ? 9 : 8)) return v;
      v = hm_case(v, index - HmBase);
      v.kind = 100 + index;
      return v;
    end
    if (index >= ThinBase + 2) begin
      if (terms < 6) return v;
      v.a[0]   = make_fp(1'b0, 30, 23'h40_0000);
      v.b[0]   = make_fp(1'b0, 30, 23'h20_0000);
      v.a[1]   = v.a[0];
      v.b[1]   = v.b[0];
      v.neg[1] = 1'b1;
      v.a[2]   = make_fp(1'b0, -6, 23'h0);
      v.a[3]   = make_fp(1'b0, -31, 23'h70_0000);
      v.a[4]   = make_fp(1'b0, -35, 23'h40_0000);
      v.a[5]   = v.a[4];
      v.kind   = 100 + index;
      return v;
    end
    if (index >= ThinBase) begin
      if (terms < 8) return v;
      v = triangle_case(v, ThinVertex0[index-ThinBase], ThinVertex1, ThinVertex2, 2, 1'b0);
      v.kind = 100 + index;
      return v;
    end
    if (index >= AreaBase) begin
      if (terms < 8) return v;
      v = area_case(v, AreaUv[index-AreaBase]);
      v.kind = 100 + index;
      return v;
    end
    if (terms < 2) return v;
    v.a[0]   = make_fp(1'b0, 30, 23'h40_0000);
    v.b[0]   = make_fp(1'b0, 30, 23'h20_0000);
    v.a[1]   = v.a[0];
    v.b[1]   = v.b[0];
    v.neg[1] = 1'b1;
    v.kind   = 100 + index;
    case (index)
      // one pair wholly below the window
      6: begin
        if (terms < 4) v.kind = -1;
        v.a[2]   = make_fp(1'b0, unit - 10, 23'h12_3457);
        v.a[3]   = v.a[2];
        v.neg[3] = 1'b1;
      end
      // two pairs across the window's last place
      7: begin
        if (terms < 6) v.kind = -1;
        v.a[2]   = make_fp(1'b0, unit + 5, 23'h00_0001);
        v.a[3]   = v.a[2];
        v.neg[3] = 1'b1;
        v.a[4]   = make_fp(1'b1, unit + 3, 23'h55_5555);
        v.b[4]   = make_fp(1'b0, 0, 23'h2a_aaab);
        v.a[5]   = v.a[4];
        v.b[5]   = v.b[4];
        v.neg[5] = 1'b1;
      end
      // no pairs: 3 - 1 - 2 units of 2^(unit - 20)
      8: begin
        if (terms < 5) v.kind = -1;
        v.a[2] = make_fp(1'b0, unit - 19, 23'h40_0000);
        v.a[3] = make_fp(1'b1, unit - 20, 23'h0);
        v.a[4] = make_fp(1'b1, unit - 19, 23'h0);
      end
      // no pairs, across the last place: x y - (x y split into two FP32 parts)
      9: begin
        if (terms < 5) v.kind = -1;
        v.a[2] = make_fp(1'b0, unit + 10, 23'h7f_ffff);
        v.b[2] = make_fp(1'b0, 0, 23'h7f_fffd);
        // (2 - 2^-23)(2 - 3 2^-23) = 4 - 2^-20 + 3 2^-46, exact in two parts
        v.a[3] = make_fp(1'b1, unit + 11, 23'h7f_fffc);
        v.a[4] = make_fp(1'b1, unit - 35, 23'h40_0000);
      end
      // four pairs below the window, over several binades
      10: begin
        if (terms < 11) v.kind = -1;
        for (int i = 2; i + 1 < 10; i += 2) begin
          v.a[i] = make_fp(i % 4 == 0, unit - i, 23'(32'h1234_5 * i));
          v.b[i] = make_fp(1'b0, -3, 23'(32'h7654_3 * i));
          v.a[i+1] = v.a[i];
          v.b[i+1] = v.b[i];
          v.neg[i+1] = 1'b1;
        end
      end
      // a pair whose sum is not zero: the smallest products are a unit apart
      11: begin
        if (terms < 4) v.kind = -1;
        v.a[2]   = make_fp(1'b0, unit - 10, 23'h12_3457);
        v.a[3]   = make_fp(1'b0, unit - 10, 23'h12_3456);
        v.neg[3] = 1'b1;
      end
      // the three of 8 without the large pair, so that nothing is lost
      12: begin
        if (terms < 3) v.kind = -1;
        v.a[0]   = make_fp(1'b0, unit - 19, 23'h40_0000);
        v.a[1]   = make_fp(1'b1, unit - 20, 23'h0);
        v.neg[1] = 1'b0;
        v.b[1]   = One;
        v.a[2]   = make_fp(1'b1, unit - 19, 23'h0);
      end
      // one product just below the window, a sum of -1 unit with one loss
      13: begin
        if (terms < 3) v.kind = -1;
        v.a[2] = make_fp(1'b1, unit - 10, 23'h0);
      end
      // a pair of products near 2^1800 that cancels, over a product near 2^-1000
      14: begin
        if (terms < 3) v.kind = -1;
        v.a[0] = make_fp(1'b0, 1000, 23'h40_0000);
        v.b[0] = make_fp(1'b0, 800, 23'h20_0000);
        v.a[1] = v.a[0];
        v.b[1] = v.b[0];
        v.a[2] = make_fp(1'b1, -1000, 23'h12_3457);
      end
      // the largest finite value and half its ulp, which rounds up to infinity
      15: begin
        v.a[0]   = make_fp(1'b0, 1023, 23'h7f_ffff);
        v.b[0]   = One;
        v.a[1]   = make_fp(1'b0, 999, 23'h0);
        v.b[1]   = One;
        v.neg[1] = 1'b0;
      end
      // the smallest normal less a little over half an ulp, which rounds below it and flushes
      16: begin
        v.a[0] = make_fp(1'b0, -1022, 23'h0);
        v.b[0] = One;
        v.a[1] = make_fp(1'b0, -1046, 23'h00_0001);
        v.b[1] = One;
      end
      // exponent sums at the top and at the bottom of their field
      17: begin
        v.a[0] = make_fp(1'b1, 1023, 23'h7f_ffff);
        v.b[0] = make_fp(1'b0, 1023, 23'h00_0001);
        v.a[1] = make_fp(1'b0, 1023, 23'h7f_fffe);
        v.b[1] = make_fp(1'b0, 1023, 23'h00_0001);
      end
      18: begin
        v.a[0]   = make_fp(1'b0, -1022, 23'h7f_ffff);
        v.b[0]   = make_fp(1'b0, -1022, 23'h00_0001);
        v.a[1]   = make_fp(1'b0, 10, 23'h0);
        v.b[1]   = make_fp(1'b0, -1032, 23'h0);
        v.neg[1] = 1'b0;
      end
      default: begin
        if (index < DepthBase + NumDepths) begin
          // two lost products a unit of their own apart
          if (terms < 4) v.kind = -1;
          v = set_product(v, 2, 1'b0, unit - Depths[index-DepthBase], 23'h12_3457);
          v = set_product(v, 3, 1'b0, unit - Depths[index-DepthBase], 23'h12_3456);
          v.neg[3] = 1'b1;
        end else if (index < DepthBase + 2 * NumDepths) begin
          // whole units kept in the window over a lost product
          if (terms < 4) v.kind = -1;
          v.a[2] = make_fp(index % 2 == 1, unit + 3, 23'h0);
          v = set_product(v, 3, 1'b1, unit - Depths[index-DepthBase-NumDepths], 23'h12_3457);
        end else if (index == DepthBase + 2 * NumDepths) begin
          // exact pairs at two depths, the lower one below the second window
          if (terms < 6) v.kind = -1;
          v = set_product(v, 2, 1'b0, unit - 100, 23'h12_3457);
          v = set_product(v, 3, 1'b1, unit - 100, 23'h12_3457);
          v = set_product(v, 4, 1'b1, unit - 400, 23'h65_4321);
          v = set_product(v, 5, 1'b0, unit - 400, 23'h65_4321);
        end else if (index == DepthBase + 2 * NumDepths + 1) begin
          // the same with the lower pair an ulp apart
          if (terms < 6) v.kind = -1;
          v = set_product(v, 2, 1'b0, unit - 100, 23'h12_3457);
          v = set_product(v, 3, 1'b1, unit - 100, 23'h12_3457);
          v = set_product(v, 4, 1'b1, unit - 400, 23'h65_4321);
          v = set_product(v, 5, 1'b0, unit - 400, 23'h65_4320);
        end else begin
          // three lost products that leave the first sum at -2 units
          if (terms < 5) v.kind = -1;
          v = set_product(v, 2, 1'b1, unit - 200, 23'h12_3457);
          v = set_product(v, 3, 1'b1, unit - 201, 23'h00_0001);
          v = set_product(v, 4, 1'b0, unit - 199, 23'h40_0000);
        end
      end
    endcase
    return v;
  endfunction

  // A pair L - L that fixes the window, whole units kept in it, with an exact rounding tie
  // now and then, and one to three products 2^100 to 2^400 below its last place, the first
  // of them negative
  function automatic vector_t deep_vector(int terms, int unsigned win_w);
    /* verilator no_inline_task */
    vector_t v;
    int unit, top, lost;
    logic [22:0] frac;
    v = empty_vector(terms);
    v.kind = 13;
    unit = 62 - int'(win_w);
    frac = 23'($urandom);
    v = set_product(v, 0, 1'b0, 60, frac);
    v = set_product(v, 1, 1'b1, 60, frac);

    // Whole units
    top = $urandom_range(0, 3) == 0 ? $urandom_range(0, 23) : $urandom_range(24, 44);
    frac = 23'($urandom);
    if (top < 23) frac &= ~23'((1 << (23 - top)) - 1);
    v = set_product(v, 2, 1'($urandom), unit + top, frac);
    if (top >= 24) begin
      frac = $urandom_range(0, 1) == 1 ? 23'h0 : 23'($urandom);
      if (top < 47) frac &= ~23'((1 << (47 - top)) - 1);
      v = set_product(v, 3, 1'($urandom), unit + top - 24, frac);
    end

    // Lost products, an exact pair now and then
    lost = $urandom_range(1, terms - 4 < 3 ? terms - 4 : 3);
    for (int i = 4; i < 4 + lost; i++) begin
      v = set_product(v, i, i == 4 ? 1'b1 : 1'($urandom), unit - int'($urandom_range(100, 400)),
                      23'($urandom));
    end
    if (lost >= 2 && $urandom_range(0, 3) == 0) begin
      v.a[5]   = v.a[4];
      v.b[5]   = v.b[4];
      v.neg[5] = 1'b1;
    end
    return v;
  endfunction

  // One product of about 2^exponent, with b a power of two when the set needs it
  function automatic vector_t tier_product(vector_t v, int i, int exponent, bit power_b);
    /* verilator no_inline_task */
    int half;
    half = exponent / 2 + int'($urandom_range(0, 6)) - 3;
    v.a[i] = make_fp(1'($urandom), half, 23'($urandom));
    v.b[i] = make_fp(1'($urandom), exponent - half, power_b ? 23'h0 : 23'($urandom));
    v.neg[i] = 1'($urandom);
    if ($urandom_range(0, 3) == 0) v.a[i][22:0] = v.a[i][22:0] & ~23'((1 << 12) - 1);
    return v;
  endfunction

  // Tiers of products far apart or close to the distance at which the operator closes a gap,
  // each one an exact pair, a product and the two xf parts of its negation, a pair an ulp
  // apart, the product and only the high part of its negation, or a single product
  function automatic vector_t tier_vector(int terms, bit power_b);
    /* verilator no_inline_task */
    vector_t v;
    xf_bits_t one_a[], one_b[];
    bit one_neg[];
    sop_model_t parts;
    int i, top, kind, shift, exp_a, exp_b;
    v = empty_vector(terms);
    v.kind = 14;
    top = int'($urandom_range(0, 1400)) - 700;
    i = 0;
    while (i < terms && top > -1900) begin
      kind = $urandom_range(0, 9);
      if (kind < 4 && i + 2 <= terms) begin
        v = tier_product(v, i, top, power_b);
        v.a[i+1] = v.a[i];
        v.b[i+1] = v.b[i];
        v.neg[i+1] = !v.neg[i];
        shift = $urandom_range(0, 4) - 2;
        exp_a = exp_of(v.a[i]);
        exp_b = exp_of(v.b[i]);
        if (exp_a > 10 && exp_a < ExpTop - 10 && exp_b > 10 && exp_b < ExpTop - 10) begin
          v.a[i+1][FracW+:ExpW] = v.a[i][FracW+:ExpW] + ExpW'(shift);
          v.b[i+1][FracW+:ExpW] = v.b[i][FracW+:ExpW] - ExpW'(shift);
        end
        i += 2;
      end else if (kind < 6 && i + 2 <= terms && top > -990 && top < 1000) begin
        v = tier_product(v, i, top, power_b);
        one_a = '{v.a[i]};
        one_b = '{v.b[i]};
        one_neg = '{1'b0};
        parts = sop_model(one_a, one_b, one_neg);
        v.a[i+1] = parts.res;
        v.b[i+1] = One;
        v.neg[i+1] = !v.neg[i];
        i += 2;
        if ((kind == 4 || $urandom_range(0, 3) == 0) && i < terms && parts.res_lo != '0) begin
          v.a[i]   = parts.res_lo;
          v.b[i]   = One;
          v.neg[i] = !v.neg[i-2];
          i++;
        end
      end else if (kind < 8 && i + 2 <= terms) begin
        v = tier_product(v, i, top, power_b);
        v.a[i+1] = v.a[i] ^ XfW'(1 << $urandom_range(0, 2));
        v.b[i+1] = v.b[i];
        v.neg[i+1] = !v.neg[i];
        i += 2;
      end else begin
        v = tier_product(v, i, top, power_b);
        i++;
      end
      case ($urandom_range(
          0, 4
      ))
        0: top -= $urandom_range(40, 100);
        1: top -= $urandom_range(70, 85);
        2: top -= $urandom_range(100, 400);
        3: top -= $urandom_range(95, 110);
        default: top -= $urandom_range(0, 1200);
      endcase
    end
    return v;
  endfunction

  // Operand lists
  function automatic vector_t gen_vector(int terms, int unsigned win_w, bit power_b);
    /* verilator no_inline_task */
    vector_t v;
    int base_a, base_b, spread, half, used, i, target;
    exact_t sum, rest;
    if (terms >= 2 && $urandom_range(0, 2) == 0) begin
      v = tier_vector(terms, power_b);
      v.model = sop_model(v.a, v.b, v.neg);
      return v;
    end
    if (terms >= 5 && $urandom_range(0, 15) == 0) begin
      v = deep_vector(terms, win_w);
      v.model = sop_model(v.a, v.b, v.neg);
      return v;
    end
    v.a = new[terms];
    v.b = new[terms];
    v.neg = new[terms];
    v.kind = $urandom_range(0, 12);
    base_a = $urandom_range(0, 800) - 400;
    base_b = $urandom_range(0, 600) - 300;
    spread = $urandom_range(0, 3) == 0 ? 100 : 20;
    for (i = 0; i < terms; i++) begin
      v.a[i]   = rand_operand(base_a - spread / 2, base_a + spread / 2);
      v.b[i]   = rand_operand(base_b - spread / 2, base_b + spread / 2);
      v.neg[i] = 1'($urandom);
      if (power_b) v.b[i][22:0] = '0;
    end
    case (v.kind)
      // exact negatives in pairs, some far below the largest
      1, 2: begin
        for (i = 0; i + 1 < terms; i += 2) begin
          if ($urandom_range(0, 1) == 1) begin
            v.a[i] = rand_operand(base_a - 70, base_a - 20);
            v.a[i][22:0] = 23'($urandom);
          end
          v.a[i+1]   = v.a[i];
          v.b[i+1]   = v.b[i];
          v.neg[i+1] = !v.neg[i];
          if (i + 3 == terms && $urandom_range(0, 1) == 1) v.a[i+2] = '0;
          case ($urandom_range(
              0, 2
          ))
            0: begin
              v.a[i+1][XfW-1] = !v.a[i+1][XfW-1];
              v.neg[i+1] = v.neg[i];
            end
            1: begin
              if (exp_of(v.a[i]) > 10 && exp_of(v.b[i]) < ExpTop - 10) begin
                v.a[i+1][FracW+:ExpW] = v.a[i][FracW+:ExpW] - ExpW'(5);
                v.b[i+1][FracW+:ExpW] = v.b[i][FracW+:ExpW] + ExpW'(5);
              end
            end
            default: ;
          endcase
        end
      end
      // a group of products cancelled by FP32 parts of its sum, not pairwise
      3, 4: begin
        half = terms / 2 > 0 ? terms / 2 : 1;
        sum  = '0;
        for (i = 0; i < half; i++) begin
          if ($urandom_range(0, 2) == 0) v.a[i] = rand_fp(base_a - 80, base_a - 30);
          sum += product(v.a[i], v.b[i], v.neg[i]);
        end
        for (i = half; i < terms; i++) v.a[i] = '0;
        v = split_value(v, -sum, half, terms - 1, used, rest);
        // now and then a last part one unit off, which leaves a tiny sum
        if (used > 0 && $urandom_range(0, 3) == 0) v.a[half+used-1] ^= XfW'(1);
        // keep one large cancelling pair in front when there is room
        if (rest == 0 && half + used + 2 <= terms && $urandom_range(0, 1) == 1) begin
          v.a[half+used] = rand_fp(base_a + 20, base_a + 60);
          v.b[half+used] = rand_fp(base_b, base_b + 20);
          v.neg[half+used] = 1'b0;
          v.a[half+used+1] = v.a[half+used];
          v.b[half+used+1] = v.b[half+used];
          v.neg[half+used+1] = 1'b1;
        end
      end
      // cross products of nearly equal edges
      5: begin
        if (terms >= 8) begin
          for (i = 0; i < terms; i++) v.a[i] = '0;
          v = cross_case(v, $urandom_range(0, 15) == 0, terms >= 9 && $urandom_range(0, 1) == 1);
        end
      end
      // exponents far apart
      6: begin
        for (i = 0; i < terms; i++) v.a[i] = rand_fp(-700, 700);
      end
      // overflow and underflow
      7: begin
        for (i = 0; i < terms; i++) begin
          if ($urandom_range(0, 1) == 1) begin
            v.a[i] = rand_fp(400, 1023);
            v.b[i] = rand_fp(500, 1023);
          end else begin
            v.a[i] = rand_fp(-1022, -500);
            v.b[i] = rand_fp(-600, -200);
          end
        end
      end
      // zeros, negative zeros and fractions under a zero exponent
      8: begin
        for (i = 0; i < terms; i++) begin
          if ($urandom_range(0, 2) == 0) v.a[i] = {1'($urandom), ExpW'(0), 23'($urandom)};
          if ($urandom_range(0, 3) == 0) v.b[i] = {1'($urandom), (XfW - 1)'(0)};
        end
      end
      // a sum just below a power of two, which rounds up into the next binade
      9: begin
        for (i = 0; i < terms; i++) v.a[i] = '0;
        v.a[0] = make_fp(1'($urandom), $urandom_range(0, 2040) - 1020, 23'h7f_ffff);
        v.b[0] = One;
        if (terms > 1) begin
          v.a[1] = {
            v.a[0][XfW-1], v.a[0][FracW+:ExpW] - ExpW'($urandom_range(23, 26)), 23'($urandom)
          };
          v.b[1] = One;
          v.neg[1] = v.neg[0];
        end
      end
      // sums near the top or the bottom of the range, now and then under a cancelling pair
      // whose products lie beyond it
      10: begin
        target = $urandom_range(0, 1) == 1 ? 1023 - $urandom_range(0, 3) :
            -1022 + $urandom_range(0, 3);
        for (i = 0; i < terms; i++) begin
          v.b[i] = rand_operand(-30, 30);
          v.a[i] = rand_operand(target - exp_of(v.b[i]) + int'(Bias) - 3,
                                target - exp_of(v.b[i]) + int'(Bias));
        end
        if (terms >= 3 && $urandom_range(0, 1) == 1) begin
          v.a[0]   = rand_fp(target > 0 ? 700 : -1022, target > 0 ? 1023 : -700);
          v.b[0]   = rand_fp(target > 0 ? 600 : -1022, target > 0 ? 1023 : -600);
          v.a[1]   = v.a[0];
          v.b[1]   = v.b[0];
          v.neg[1] = !v.neg[0];
        end
      end
      // the span of a hit's intermediates, 2^-745 to 2^555
      11: begin
        for (i = 0; i < terms; i++) begin
          v.a[i] = rand_operand(-400, 300);
          v.b[i] = rand_operand(-345, 255);
        end
      end
      // a cancelling pair over products at random depths below the window, now and then in
      // pairs or kept whole in the window
      12: begin
        target = $urandom_range(0, 1800) - 200;
        v.a[0] = rand_fp(target / 2 - 2, target / 2);
        v.b[0] = rand_fp(target - target / 2 - 2, target - target / 2);
        if (terms >= 2) begin
          v.a[1]   = v.a[0];
          v.b[1]   = v.b[0];
          v.neg[1] = !v.neg[0];
        end
        for (i = 2; i < terms; i++) begin
          case ($urandom_range(
              0, 5
          ))
            0: spread = $urandom_range(int'(win_w) - 50, int'(win_w) + 10);
            1: spread = $urandom_range(int'(win_w) + 10, int'(win_w) + 200);
            2: spread = $urandom_range(int'(win_w) + 20, int'(win_w) + 40);
            default: spread = $urandom_range(int'(win_w) + 10, int'(win_w) + 1800);
          endcase
          v = set_product(v, i, 1'($urandom), target - spread, 23'($urandom));
          if ($urandom_range(0, 3) == 0) v.a[i][22:0] = '0;
          if (i > 2 && $urandom_range(0, 3) == 0) begin
            v.a[i]   = v.a[i-1];
            v.b[i]   = v.b[i-1];
            v.neg[i] = !v.neg[i-1];
            if ($urandom_range(0, 1) == 1) v.a[i] ^= XfW'(1);
          end
        end
      end
      default: ;
    endcase
    if (power_b) begin
      for (i = 0; i < terms; i++) v.b[i][22:0] = '0;
    end
    v.model = sop_model(v.a, v.b, v.neg);
    return v;
  endfunction

  // Statistics
  int checked[NumSets];
  int directed[NumSets];
  int exact_zeros[NumSets];
  int cancelled[NumSets][4];

  // Both ends of the exponent range, over all sets
  localparam int EndBinades = 16;
  int top_results, bottom_results, saturated, flushed, huge_products, tiny_products;

  // Round to nearest even of a value at the model scale, written apart from the model
  function automatic xf_bits_t exact_rne(exact_t x);
    /* verilator no_inline_task */
    exact_t magnitude, mant, rest, half;
    int length, exponent;
    bit sign;
    if (x == 0) return '0;
    sign = x < 0;
    magnitude = sign ? -x : x;
    length = bit_length(magnitude);
    if (length > 24) begin
      mant = magnitude >>> (length - 24);
      rest = magnitude - (mant <<< (length - 24));
      half = exact_t'(1) <<< (length - 25);
      if (rest > half || (rest == half && mant[0])) mant += 1;
      if (mant == (exact_t'(1) <<< 24)) begin
        mant = mant >>> 1;
        length++;
      end
    end else begin
      mant = magnitude <<< (24 - length);
    end
    exponent = length - 1 - ScaleLog2 + int'(Bias);
    if (exponent >= ExpTop) return {sign, ExpW'(ExpTop), FracW'(0)};
    if (exponent <= 0) return {sign, (XfW - 1)'(0)};
    return {sign, ExpW'(exponent), mant[FracW-1:0]};
  endfunction

  function automatic exact_t value_of(xf_bits_t x);
    /* verilator no_inline_task */
    exact_t value;
    if (exp_of(x) == 0) return '0;
    value = exact_t'({1'b1, x[FracW-1:0]}) <<< (exp_of(x) - int'(Bias) - int'(FracW) + ScaleLog2);
    return x[XfW-1] ? -value : value;
  endfunction

  // Low part by exact_rne: the residual of a finite nonzero result, a zero result's own zero
  // and +0 for an infinity
  function automatic xf_bits_t exact_low(exact_t x, xf_bits_t res);
    /* verilator no_inline_task */
    if (exp_of(res) == 0) return res;
    if (exp_of(res) == ExpTop) return '0;
    return exact_rne(x - value_of(res));
  endfunction

  // Tail by rounding written apart from the model: the residual rounded to 48 bits, less the low
  // part at 24 bits, both before any flush
  function automatic exact_t exact_round(exact_t magnitude, int bits);
    /* verilator no_inline_task */
    exact_t mant, rest, half;
    int length;
    length = bit_length(magnitude);
    if (length <= bits) return magnitude;
    mant = magnitude >>> (length - bits);
    rest = magnitude - (mant <<< (length - bits));
    half = exact_t'(1) <<< (length - bits - 1);
    if (rest > half || (rest == half && mant[0])) mant += 1;
    return mant <<< (length - bits);
  endfunction

  function automatic exact_t exact_tail_value(exact_t x, xf_bits_t res);
    /* verilator no_inline_task */
    exact_t residual, magnitude, wide, low;
    residual = x - value_of(res);
    magnitude = residual < 0 ? -residual : residual;
    wide = exact_round(magnitude, 48);
    low = exact_round(magnitude, 24);
    return residual < 0 ? low - wide : wide - low;
  endfunction

  int tails_checked = 0, tails_nonzero = 0, tails_negative = 0;

  // The tail must be exact, and the three parts must hold the sum to 2^-72 of itself.
  task automatic check_tail(int set, vector_t v, xf_bits_t low, xf_bits_t got);
    sop_model_t m;
    exact_t tail, error, magnitude;
    m = v.model;
    if (!SetHasTail[set]) begin
      if (got !== '0) fail($sformatf("set %0d: tail %h without HasTail", set, got));
      return;
    end
    tails_checked++;
    if (exp_of(m.res) == 0 || exp_of(m.res) == ExpTop) begin
      if (got !== low) fail($sformatf("set %0d: tail %h of a zero or infinite sum", set, got));
      return;
    end
    tail = exact_tail_value(m.exact, m.res);
    if (tail != 0) tails_nonzero++;
    if (got[XfW-1] != low[XfW-1] && exp_of(got) != 0) tails_negative++;
    if (got !== m.res_tail || got !== exact_rne(tail)) begin
      fail($sformatf(
           "set %0d kind %0d tail: got %h, expected %h (res %h low %h) neg %p a%s b%s",
           set,
           v.kind,
           got,
           exact_rne(
               tail
           ),
           m.res,
           low,
           v.neg,
           hex_list(
               v.a
           ),
           hex_list(
               v.b
           )
           ));
      return;
    end
    if (exp_of(low) != 0 && exp_of(got) != 0) begin
      error = m.exact - value_of(m.res) - value_of(low) - value_of(got);
      magnitude = m.exact < 0 ? -m.exact : m.exact;
      if (error < 0) error = -error;
      if ((error <<< 72) > magnitude) begin
        fail($sformatf("set %0d kind %0d: three parts off by more than 2^-72", set, v.kind));
      end
    end
  endtask

  task automatic check_res(int set, vector_t v, xf_bits_t got);
    sop_model_t m;
    m = v.model;
    checked[set]++;
    if (v.kind >= 100) directed[set]++;
    if (m.exact == 0) exact_zeros[set]++;
    else cancelled[set][m.cancelled_tiers>3?3 : m.cancelled_tiers]++;
    if (exp_of(m.res) >= ExpTop - EndBinades && exp_of(m.res) < ExpTop) top_results++;
    if (exp_of(m.res) > 0 && exp_of(m.res) <= EndBinades) bottom_results++;
    if (exp_of(m.res) == ExpTop) saturated++;
    if (m.exact != 0 && exp_of(m.res) == 0) flushed++;
    if (m.exp_max >= 3 * int'(Bias)) huge_products++;
    if (m.exp_max > 0 && m.exp_max <= int'(Bias)) tiny_products++;
    if (got !== m.res || got !== exact_rne(m.exact)) begin
      fail($sformatf(
           "set %0d kind %0d res: got %h, exact sum %h (%0d tiers, %0d cancelled) neg %p a%s b%s",
           set,
           v.kind,
           got,
           exact_rne(
               m.exact
           ),
           m.tiers,
           m.cancelled_tiers,
           v.neg,
           hex_list(
               v.a
           ),
           hex_list(
               v.b
           )
           ));
    end
  endtask

  task automatic check_low(int set, vector_t v, xf_bits_t got);
    sop_model_t m;
    m = v.model;
    if (!SetHasLow[set]) begin
      if (got !== '0) fail($sformatf("set %0d: low part %h without HasLow", set, got));
      return;
    end
    if (got !== m.res_lo || got !== exact_low(m.exact, m.res)) begin
      fail($sformatf(
           "set %0d kind %0d low: got %h, exact residual rounds to %h (res %h) neg %p a%s b%s",
           set,
           v.kind,
           got,
           exact_low(
               m.exact, m.res
           ),
           m.res,
           v.neg,
           hex_list(
               v.a
           ),
           hex_list(
               v.b
           )
           ));
    end
  endtask

  for (genvar s = 0; s < NumSets; s++) begin : g_set
    localparam int unsigned Terms = SetTerms[s];

    // b starts at 1.0, because the operator checks it for a power of two from the first clock
    logic [Terms-1:0][XfW-1:0] a, b = {Terms{One}};
    logic [Terms-1:0] neg;
    xf_bits_t res, res_lo, res_tail;
    xf_bits_t low_seen[$];
    vector_t pending[$], low_pending[$], tail_pending[$];
    int directed_index = 0;

    krl_fp_sop #(
        .NumTerms   (Terms),
        .Latency    (SopLat),
        .PowerOfTwoB(SetPowerOfTwo[s]),
        .HasLow     (SetHasLow[s]),
        .HasTail    (SetHasTail[s])
    ) u_sop (
        .clk_i     (clk),
        .a_i       (a),
        .b_i       (b),
        .neg_i     (neg),
        .res_o     (res),
        .res_lo_o  (res_lo),
        .res_tail_o(res_tail)
    );

    always @(posedge clk) begin
      vector_t v;
      if (tail_pending.size() > 0)
        check_tail(s, tail_pending.pop_front(), low_seen.pop_front(), res_tail);
      if (low_pending.size() > 0) begin
        v = low_pending.pop_front();
        check_low(s, v, res_lo);
        tail_pending.push_back(v);
        low_seen.push_back(res_lo);
      end
      if (pending.size() > SopLat) begin
        v = pending.pop_front();
        check_res(s, v, res);
        low_pending.push_back(v);
      end
      if (cycle < NumCycles) begin
        v.kind = -1;
        while (directed_index < NumDirected && v.kind < 0) begin
          v = directed_vector(Terms, SetWin[s], directed_index);
          directed_index++;
          if (v.kind >= 0 && SetPowerOfTwo[s]) begin
            for (int i = 0; i < Terms; i++) v.b[i][22:0] = '0;
          end
          if (v.kind >= 0) v.model = sop_model(v.a, v.b, v.neg);
        end
        if (v.kind < 0) v = gen_vector(Terms, SetWin[s], SetPowerOfTwo[s]);
        for (int i = 0; i < Terms; i++) begin
          a[i]   <= v.a[i];
          b[i]   <= v.b[i];
          neg[i] <= v.neg[i];
        end
        pending.push_back(v);
      end
    end
  end

  // Every set of five or more terms must see two cancelled tiers above its result, and every
  // set of seven or more three.
  initial begin
    $urandom(11);
    void'($value$plusargs("max_shown=%d", max_shown));
    wait (cycle == NumCycles + 10);
    for (int s = 0; s < NumSets; s++) begin
      $write("set %2d (%2d terms%s%s): %0d checked (%0d directed), exact zeros %0d, ", s,
             SetTerms[s], SetPowerOfTwo[s] ? ", b powers of two" : "",
             SetHasLow[s] ? (SetHasTail[s] ? ", low part and tail" : ", low part") : "",
             checked[s], directed[s], exact_zeros[s]);
      $display("cancelled tiers above the result 0/1/2/3+ %0d/%0d/%0d/%0d", cancelled[s][0],
               cancelled[s][1], cancelled[s][2], cancelled[s][3]);
      if ((SetTerms[s] >= 3 && cancelled[s][1] + cancelled[s][2] + cancelled[s][3] == 0)
          || (SetTerms[s] >= 5 && cancelled[s][2] + cancelled[s][3] == 0)
          || (SetTerms[s] >= 7 && cancelled[s][3] == 0)) begin
        fail($sformatf("set %0d: too few cancelled tiers", s));
      end
    end
    $display("range ends: %0d results in the top %0d binades and %0d in the bottom ones,",
             top_results, EndBinades, bottom_results);
    $display("  %0d saturated, %0d flushed, largest product above 2^1023", saturated, flushed);
    $display("  in %0d sums and below 2^-1021 in %0d", huge_products, tiny_products);
    $display("tails: %0d checked, %0d not zero, %0d against the sign of the low part",
             tails_checked, tails_nonzero, tails_negative);
    if (tails_nonzero == 0 || tails_negative == 0) fail("tails not exercised");
    if (top_results == 0 || bottom_results == 0 || saturated == 0 || flushed == 0 ||
        huge_products == 0 || tiny_products == 0) begin
      fail("an end of the exponent range was not reached");
    end
    if (errors == 0) $display("PASS krl_fp_sop: exact model");
    else $display("FAIL krl_fp_sop: %0d errors", errors);
    $finish;
  end

endmodule
