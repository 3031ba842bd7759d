// Major-axis direction of the anisotropic footprint
//
// We form the UV image from the three vertex weights w0, w1 and w2, which sum to zero, as
// u = (ua - uj) wa + (ub - uj) wb and likewise for v, in xf with one rounding per component.
// The pivot j is the vertex whose coordinate has the smallest exponent, chosen for u and v
// apart, and a and b are the two after it. The sum takes the record's UV values directly and
// all three parts of the weights, so no UV difference is rounded. The weights come later than
// the UV values, in cycle WeightCycle, and the UV values wait for them.
// Both components are then aligned to a 16-bit fixed point, one SFU rsqrt of
// their squared length normalizes them, and the result is rounded to s1.14. A
// zero image gives (1.0, 0).
module krl_major_axis
  import krl_pkg::*;
#(
    parameter type sfu_req_t = krl_sfu_req_t,
    parameter type sfu_rsp_t = krl_sfu_rsp_t,
    parameter int unsigned WeightCycle = 3,
    parameter int unsigned Latency = WeightCycle + 16,
    localparam int unsigned NumVerts = 3,
    localparam int unsigned NumCoords = 2
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic phase_i,

    input logic                                in_valid_i,
    input fp32_t [NumVerts-1:0][NumCoords-1:0] uv_i,
    input xf_t   [NumVerts-1:0]                weight_i,
    input xf_t   [NumVerts-1:0]                weight_lo_i,
    input xf_t   [NumVerts-1:0]                weight_tail_i,

    output sfu_req_t sfu_req_o,
    input  sfu_rsp_t sfu_rsp_i,

    output logic [AxisW-1:0] axis_u_o,
    output logic [AxisW-1:0] axis_v_o
);

  localparam int unsigned CoordU = 0;
  localparam int unsigned CoordV = 1;
  localparam int unsigned VertexW = 2;
  localparam int unsigned ImageTerms = 12;
  localparam int unsigned FixW = 16;
  localparam int unsigned SignedW = FixW + 1;
  localparam int unsigned SquareW = 2 * FixW;
  localparam int unsigned LengthW = SquareW + 1;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned ProductW = SignedW + SfuMantW;
  localparam int unsigned AxisFracW = 14;
  localparam logic signed [AxisW-1:0] AxisOne = AxisW'(1) <<< AxisFracW;

  // A nonzero image has a squared length in [2^30, 2^33), so its rsqrt leaves
  // exactly three shifts, and product bits below the smallest rounding bit are
  // never read.
  localparam int unsigned LengthMinLog = 2 * (FixW - 1);
  localparam int unsigned ShiftMin = LogFracW - AxisFracW + LengthMinLog / 2;
  localparam int unsigned NumShifts = 3;
  localparam int unsigned ShiftSelW = 2;
  localparam int unsigned KeptW = ProductW - (ShiftMin - 1);

  // Schedule in cycles after the hit is presented
  localparam int unsigned SopLat = 6;
  localparam int unsigned OperandCycle = WeightCycle;
  localparam int unsigned ImageCycle = OperandCycle + 1;
  localparam int unsigned AlignCycle = ImageCycle + SopLat + 1;
  localparam int unsigned LengthCycle = AlignCycle + 1;
  localparam int unsigned RsqrtCycle = LengthCycle + 1;
  localparam int unsigned ScaleCycle = RsqrtCycle + SfuLat;
  localparam int unsigned Stages = ScaleCycle + 1;

  // The instance states the cycles that its schedule expects. The u component
  // comes first, with phase_i low, so the weights come an odd number of cycles
  // after the hit.
  if (WeightCycle % 2 != 1) begin : g_bad_weight
    $error("krl_major_axis takes its weights an odd number of cycles after the hit");
  end

  if (Latency != Stages) begin : g_bad_latency
    $error("krl_major_axis ends 16 cycles after its weights");
  end

  localparam int unsigned UvSlot = slot_for(0, OperandCycle + 1);
  localparam int unsigned FixSlot = slot_for(AlignCycle, ScaleCycle);

  typedef logic signed [SignedW-1:0] fix_t;

  typedef struct packed {
    fix_t u;
    fix_t v;
    logic zero;
  } fix_pair_t;

  logic [Latency:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], in_valid_i};
    end
  end

  // UV line and weights
  // Every operand of the image sum comes from a register of this module,
  // because the multipliers of its first stage need the whole cycle. The
  // weights arrive with phase_i low and are held for the v component.
  fp32_t [UvSlot:0][NumVerts-1:0][NumCoords-1:0] uv_line_q;
  fp32_t [NumVerts-1:0][NumCoords-1:0] uv_q;
  xf_t [NumVerts-1:0] weight_q, weight_lo_q, weight_tail_q;

  always_ff @(posedge clk_i) begin
    if (phase_i) begin
      uv_line_q[0] <= uv_i;
      for (int m = 1; m <= UvSlot; m++) begin
        uv_line_q[m] <= uv_line_q[m-1];
      end
    end else begin
      weight_q    <= weight_i;
      weight_lo_q <= weight_lo_i;
      weight_tail_q <= weight_tail_i;
    end
  end

  assign uv_q = uv_line_q[UvSlot];

  // UV operands and weights, u with phase_i low and v with phase_i high, turned so that the
  // pivot comes first. Any pivot gives the same exact image, because the weights sum to zero.
  // We take the vertex with the smallest coordinate, because its term then drops out of the
  // error. That keeps the error within three times that of the plain sum u0 w0 + u1 w1 + u2 w2,
  // and unlike that sum it does not grow with an offset common to the three coordinates.
  int unsigned coord;
  xf_t [NumVerts-1:0] uv_xf, weight_now, weight_lo_now, weight_tail_now;
  logic [NumVerts-1:0][Fp32ExpW-1:0] uv_exp;
  logic [VertexW-1:0] pivot, first, second;
  xf_t uv_pivot_q, uv_first_q, uv_second_q;
  xf_t weight_first_q, weight_second_q, weight_first_lo_q, weight_second_lo_q;
  xf_t weight_first_tail_q, weight_second_tail_q;

  assign coord = phase_i ? CoordV : CoordU;
  assign weight_now = phase_i ? weight_q : weight_i;
  assign weight_lo_now = phase_i ? weight_lo_q : weight_lo_i;
  assign weight_tail_now = phase_i ? weight_tail_q : weight_tail_i;

  always_comb begin
    for (int k = 0; k < NumVerts; k++) begin
      uv_xf[k]  = xf_from_flushed(uv_q[k][coord]);
      uv_exp[k] = uv_q[k][coord][Fp32FracW+:Fp32ExpW];
    end
    if (uv_exp[0] <= uv_exp[1] && uv_exp[0] <= uv_exp[2]) begin
      pivot = VertexW'(0);
    end else if (uv_exp[1] <= uv_exp[2]) begin
      pivot = VertexW'(1);
    end else begin
      pivot = VertexW'(2);
    end
    first  = (pivot == VertexW'(2)) ? VertexW'(0) : pivot + VertexW'(1);
    second = (pivot == VertexW'(0)) ? VertexW'(2) : pivot - VertexW'(1);
  end

  always_ff @(posedge clk_i) begin
    uv_pivot_q           <= uv_xf[pivot];
    uv_first_q           <= uv_xf[first];
    uv_second_q          <= uv_xf[second];
    weight_first_q       <= weight_now[first];
    weight_second_q      <= weight_now[second];
    weight_first_lo_q    <= weight_lo_now[first];
    weight_second_lo_q   <= weight_lo_now[second];
    weight_first_tail_q  <= weight_tail_now[first];
    weight_second_tail_q <= weight_tail_now[second];
  end

  // Image as ua wa + ub wb - uj wa - uj wb, with each weight taken as its three parts
  xf_t [ImageTerms-1:0] image_a, image_b;
  xf_t image;
  xf_t image_u_q;

  assign image_a = {{3{uv_first_q}}, {3{uv_second_q}}, {6{uv_pivot_q}}};
  assign image_b = {
    weight_first_q,
    weight_first_lo_q,
    weight_first_tail_q,
    weight_second_q,
    weight_second_lo_q,
    weight_second_tail_q,
    weight_first_q,
    weight_first_lo_q,
    weight_first_tail_q,
    weight_second_q,
    weight_second_lo_q,
    weight_second_tail_q
  };

  krl_fp_sop #(
      .NumTerms(ImageTerms),
      .Latency (SopLat)
  ) u_image (
      .clk_i     (clk_i),
      .a_i       (image_a),
      .b_i       (image_b),
      .neg_i     (12'b0000_0011_1111),
      .res_o     (image),
      .res_lo_o  (),
      .res_tail_o()
  );

  always_ff @(posedge clk_i) begin
    if (phase_i) begin
      image_u_q <= image;
    end
  end

  // Align both components to the larger exponent, 16 bits of magnitude
  function automatic fix_t to_fix(xf_t value, logic [XfExpW-1:0] exp_max);
    logic [XfExpW-1:0] gap;
    logic [  FixW-1:0] magnitude;
    gap = exp_max - value[XfMagW-1:XfFracW];
    magnitude = (value[XfMagW-1:XfFracW] == '0 || gap >= XfExpW'(FixW)) ? '0 :
        {1'b1, value[XfFracW-1-:FixW-1]} >> gap;
    return value[XfW-1] ? -fix_t'(magnitude) : fix_t'(magnitude);
  endfunction

  logic [XfExpW-1:0] exp_max;
  fix_pair_t fix_in;
  fix_pair_t [FixSlot:0] fix_q;

  always_comb begin
    exp_max = (image_u_q[XfMagW-1:XfFracW] > image[XfMagW-1:XfFracW]) ?
        image_u_q[XfMagW-1:XfFracW] : image[XfMagW-1:XfFracW];
    fix_in.u = to_fix(image_u_q, exp_max);
    fix_in.v = to_fix(image, exp_max);
    fix_in.zero = exp_max == '0;
  end

  always_ff @(posedge clk_i) begin
    if (!phase_i) begin
      fix_q <= {fix_q[FixSlot-1:0], fix_in};
    end
  end

  // Squared length. The larger component is at least 2^15, so the sum lies in [2^30, 2^33).
  logic [SquareW-1:0] square_u, square_v;
  logic [LengthW-1:0] length_q;
  xf_t length_xf;

  assign square_u = SquareW'(fix_q[0].u * fix_q[0].u);
  assign square_v = SquareW'(fix_q[0].v * fix_q[0].v);

  always_ff @(posedge clk_i) begin
    length_q <= LengthW'(square_u) + LengthW'(square_v);
  end

  always_comb begin
    if (length_q[LengthW-1]) begin
      length_xf = {1'b0, XfExpW'(XfBias + LengthW - 1), length_q[LengthW-2-:XfFracW]};
    end else if (length_q[LengthW-2]) begin
      length_xf = {1'b0, XfExpW'(XfBias + LengthW - 2), length_q[LengthW-3-:XfFracW]};
    end else begin
      length_xf = {1'b0, XfExpW'(XfBias + LengthW - 3), length_q[LengthW-4-:XfFracW]};
    end
  end

  always_comb begin
    sfu_req_o = '0;
    sfu_req_o.valid = valid_q[RsqrtCycle];
    sfu_req_o.op = KrlSfuRsqrt;
    sfu_req_o.operand = length_xf;
  end

  // Scale by the mantissa, then shift by the exponent and round to s1.14
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [KeptW-1:0] kept_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The low product bits only carry into the kept ones
  product_t product_u, product_v;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ShiftW-1:0] shift;
  kept_t kept_u_q, kept_v_q;
  logic [ShiftSelW-1:0] shift_select_q;
  logic zero_q;

  assign product_u = fix_q[FixSlot].u * $signed({1'b0, sfu_rsp_i.mant});
  assign product_v = fix_q[FixSlot].v * $signed({1'b0, sfu_rsp_i.mant});
  assign shift = ShiftW'(LogFracW - AxisFracW) - ShiftW'(sfu_rsp_i.exp);

  always_ff @(posedge clk_i) begin
    if (valid_q[ScaleCycle]) begin
      kept_u_q       <= product_u[ProductW-1:ShiftMin-1];
      kept_v_q       <= product_v[ProductW-1:ShiftMin-1];
      shift_select_q <= ShiftSelW'(shift - ShiftW'(ShiftMin));
      zero_q         <= fix_q[FixSlot].zero;
    end
  end

  // Rounding at bit ShiftMin + select - 1 of the product is rounding at bit
  // select of the kept bits.
  function automatic logic [AxisW-1:0] to_axis(kept_t kept, logic [ShiftSelW-1:0] select);
    kept_t rounded;
    rounded = (kept + (kept_t'(1) <<< select)) >>> (select + 1'b1);
    if (rounded > kept_t'(AxisOne)) begin
      return AxisOne;
    end
    if (rounded < -kept_t'(AxisOne)) begin
      return -AxisOne;
    end
    return AxisW'(rounded);
  endfunction

  assign axis_u_o = zero_q ? AxisOne : to_axis(kept_u_q, shift_select_q);
  assign axis_v_o = zero_q ? '0 : to_axis(kept_v_q, shift_select_q);

  // Response fields that the axis path does not read
  logic unused_rsp;
  assign unused_rsp = ^{sfu_rsp_i.is_zero, sfu_rsp_i.is_inf, sfu_rsp_i.log2};

`ifndef SYNTHESIS
  in_odd_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> phase_i);
  rsqrt_due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[ScaleCycle] |-> sfu_rsp_i.valid);
  shift_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[ScaleCycle] && !fix_q[FixSlot].zero
    |-> shift inside {[ShiftW'(ShiftMin) : ShiftW'(ShiftMin + NumShifts - 1)]});
`endif

endmodule
