// Texture sampler position and wrap of one axis
//
// We turn a quad's centre, probe offset and half step into the two wrapped texel
// coordinates of its bilinear footprint on one axis, in four stages that load together on
// en_i. The step keeps only its low 32 bits of 2^-16 texels, which is exact for repeat and
// mirrored repeat because their periods are at most 2^29. For the clamp modes a step of
// 2^31 or more puts every nonzero probe offset beyond the level, so we keep its direction
// only.
module krl_smp_axis
  import krl_smp_pkg::*;
#(
    localparam int unsigned CoordW = LogSizeMax
) (
    input logic clk_i,
    input logic en_i,

    // Quad fields of this axis
    input logic          [ LogSizeW-1:0] log2_size_i,
    input logic          [MipLevelW-1:0] level_i,
    input krl_smp_wrap_e                 wrap_i,
    input logic signed   [  CenterW-1:0] center_i,
    input logic signed   [   ProbeW-1:0] probe_i,
    input krl_smp_step_t                 step_i,

    // Texels x0 and x0 + 1 after the wrap, four clocks later
    output logic [LogSizeW-1:0] log2_level_o,
    output logic [  CoordW-1:0] coord_a_o,
    output logic [  CoordW-1:0] coord_b_o,
    output logic                border_a_o,
    output logic                border_b_o,
    output logic [    SubW-1:0] frac_o
);

  localparam int unsigned ShiftW = $clog2(StepShiftMax + 1);
  localparam int unsigned StepExtW = StepMantW + StepPlaceMax;  // step below 2^55
  localparam int unsigned StepKeepW = 32;
  localparam int unsigned ProbeMagW = ProbeW - 1;
  localparam int unsigned ProductW = StepKeepW + ProbeMagW;
  localparam int unsigned HalfW = SubW + SubW;  // 2^-16 texel units
  localparam int unsigned PositionW = ProductW + 2;
  localparam int unsigned PosTexelW = PositionW - HalfW;  // x0 before the wrap
  localparam int unsigned PosSubW = PositionW - SubW;  // position in 1/256 texels
  localparam int unsigned MirrorW = CoordW + 1;
  localparam logic signed [CenterW-1:0] HalfTexel = CenterW'(1 << (SubW - 1));

  // Stage 1: step in 2^-16 texels, centre X in 1/256 texels
  logic          [ LogSizeW-1:0] size_1_q;
  logic          [StepKeepW-1:0] step_1_q;
  logic                          far_1_q;
  logic signed   [  CenterW-1:0] center_1_q;
  logic          [ProbeMagW-1:0] probe_mag_1_q;
  logic                          neg_1_q;
  krl_smp_wrap_e                 wrap_1_q;

  // Stage 2: offset magnitude
  logic          [ LogSizeW-1:0] size_2_q;
  logic          [ ProductW-1:0] offset_2_q;
  logic                          far_2_q;
  logic signed   [  CenterW-1:0] center_2_q;
  logic                          neg_2_q;
  krl_smp_wrap_e                 wrap_2_q;

  // Stage 3: position in 1/256 texels
  logic          [ LogSizeW-1:0] size_3_q;
  logic signed   [  PosSubW-1:0] position_3_q;
  logic                          far_3_q;
  logic                          neg_3_q;
  krl_smp_wrap_e                 wrap_3_q;

  logic          [ LogSizeW-1:0] size;
  logic          [   ShiftW-1:0] shift;
  logic          [ StepExtW-1:0] step_full;
  // Bits below 1/256 texel only carry into the position
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed   [PositionW-1:0] position;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [PositionW-1:0] offset_signed;
  logic signed   [PosTexelW-1:0] texel;
  logic          [   CoordW-1:0] size_mask;
  logic          [  MirrorW-1:0] mirror_a;
  logic          [  MirrorW-1:0] mirror_b;
  logic                          below_a;
  logic                          below_b;
  logic                          above_a;
  logic                          above_b;
  logic          [   CoordW-1:0] coord_a;
  logic          [   CoordW-1:0] coord_b;
  logic                          border_a;
  logic                          border_b;

  // Stage 1: the step is mant * 2^(E + wl), shifted right from 2^StepPlaceMax above its place
  assign size = log2_size_i > LogSizeW'(level_i) ? log2_size_i - LogSizeW'(level_i) : '0;
  assign shift = ShiftW'(StepPlaceMax) - ShiftW'(step_i.exp) - ShiftW'(size);
  assign step_full = {step_i.mant, {StepPlaceMax{1'b0}}} >> shift;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      size_1_q      <= size;
      step_1_q      <= step_full[StepKeepW-1:0];
      far_1_q       <= step_full[StepExtW-1:StepKeepW-1] != '0;
      center_1_q    <= (center_i >>> (LogSizeW'(LogSizeMax) - size)) - HalfTexel;
      probe_mag_1_q <= probe_i[ProbeW-1] ? ProbeMagW'(-probe_i) : ProbeMagW'(probe_i);
      neg_1_q       <= step_i.neg ^ probe_i[ProbeW-1];
      wrap_1_q      <= wrap_i;
    end
  end

  // Stage 2
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      size_2_q   <= size_1_q;
      offset_2_q <= ProductW'(probe_mag_1_q) * ProductW'(step_1_q);
      far_2_q    <= far_1_q && probe_mag_1_q != '0;
      center_2_q <= center_1_q;
      neg_2_q    <= neg_1_q;
      wrap_2_q   <= wrap_1_q;
    end
  end

  // Stage 3: P = 256 X + c * step
  assign offset_signed = PositionW'(offset_2_q) ^ {PositionW{neg_2_q}};
  assign position = (PositionW'(center_2_q) <<< SubW) + signed'(offset_signed) +
      PositionW'(neg_2_q);

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      size_3_q     <= size_2_q;
      position_3_q <= position[PositionW-1:SubW];
      far_3_q      <= far_2_q;
      neg_3_q      <= neg_2_q;
      wrap_3_q     <= wrap_2_q;
    end
  end

  // Stage 4: wrap
  assign texel     = position_3_q[PosSubW-1:SubW];
  assign size_mask = CoordW'((1 << size_3_q) - 1);

  // Mirrored repeat reflects the odd periods, which is the complement of the low bits
  assign mirror_a  = MirrorW'(texel);
  assign mirror_b  = MirrorW'(texel) + 1'b1;

  // Clamp modes: beyond either edge for x0 and x0 + 1
  always_comb begin
    if (far_3_q) begin
      below_a = neg_3_q;
      below_b = neg_3_q;
      above_a = !neg_3_q;
      above_b = !neg_3_q;
    end else begin
      below_a = texel < 0;
      below_b = texel < -1;
      above_a = texel >= PosTexelW'(1 << size_3_q);
      above_b = texel >= PosTexelW'((1 << size_3_q) - 1);
    end
  end

  always_comb begin
    border_a = 1'b0;
    border_b = 1'b0;
    unique case (wrap_3_q)
      KrlSmpRepeat: begin
        coord_a = CoordW'(texel) & size_mask;
        coord_b = (CoordW'(texel) + 1'b1) & size_mask;
      end
      KrlSmpMirror: begin
        coord_a = (mirror_a[size_3_q] ? ~CoordW'(mirror_a) : CoordW'(mirror_a)) & size_mask;
        coord_b = (mirror_b[size_3_q] ? ~CoordW'(mirror_b) : CoordW'(mirror_b)) & size_mask;
      end
      KrlSmpEdge: begin
        coord_a = below_a ? '0 : above_a ? size_mask : CoordW'(texel);
        coord_b = below_b ? '0 : above_b ? size_mask : CoordW'(texel) + 1'b1;
      end
      default: begin
        border_a = below_a || above_a;
        border_b = below_b || above_b;
        coord_a  = border_a ? '0 : CoordW'(texel);
        coord_b  = border_b ? '0 : CoordW'(texel) + 1'b1;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      log2_level_o <= size_3_q;
      coord_a_o    <= coord_a;
      coord_b_o    <= coord_b;
      border_a_o   <= border_a;
      border_b_o   <= border_b;
      frac_o       <= position_3_q[SubW-1:0];
    end
  end

endmodule
