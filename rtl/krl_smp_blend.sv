// Bilinear blend and level weight of one channel
//
// The four texel codes of a quad are blended at the fractions fx and fy in three stages and the
// exact blend is then scaled by the quad's level weight. Every stage loads on its own valid from
// the filter, which keeps the quad's other fields, so the term is valid four cycles after the
// codes.
module krl_smp_blend
  import krl_smp_pkg::*;
#(
    parameter  int unsigned CodeW = 17,
    localparam int unsigned TermW = CodeW + 2 * SubW + WeightW
) (
    input logic clk_i,
    input logic rst_ni,

    // Texel codes
    input logic                             code_valid_i,
    input logic [QuadTexels-1:0][CodeW-1:0] code_i,

    // Row at fx
    input logic            corner_valid_i,
    input logic [SubW-1:0] frac_u_i,

    // Column at fy
    input logic            row_valid_i,
    input logic [SubW-1:0] frac_v_i,

    // Level weight
    input  logic               quad_valid_i,
    input  logic [WeightW-1:0] level_weight_i,
    output logic [  TermW-1:0] term_o
);

  localparam int unsigned SlopeW = CodeW + 1;
  localparam int unsigned TwistW = CodeW + 2;
  localparam int unsigned RowW = CodeW + SubW;
  localparam int unsigned QuadW = RowW + SubW;

  logic signed [SubW:0] frac_u;
  logic signed [SubW:0] frac_v;

  assign frac_u = {1'b0, frac_u_i};
  assign frac_v = {1'b0, frac_v_i};

  // We blend as 2^16 c0 + 2^8 fx (c1 - c0) + 2^8 fy (c2 - c0) + fx fy (c3 - c2 - c1 + c0), one
  // row and then the column, which takes three 8-bit multiplies instead of four 16-bit ones.
  // The differences are signed, and every sum is exactly the four-weight sum.

  // Corner, slopes and cross term, each exact in its width
  logic        [ CodeW-1:0] corner_q;
  logic signed [SlopeW-1:0] slope_u_q;
  logic signed [SlopeW-1:0] slope_v_q;
  logic signed [TwistW-1:0] twist_q;

  always_ff @(posedge clk_i) begin
    if (code_valid_i) begin
      corner_q <= code_i[0];
      slope_u_q <= SlopeW'(code_i[1]) - SlopeW'(code_i[0]);
      slope_v_q <= SlopeW'(code_i[2]) - SlopeW'(code_i[0]);
      twist_q <= TwistW'(code_i[3]) - TwistW'(code_i[2]) - TwistW'(code_i[1]) + TwistW'(code_i[0]);
    end
  end

  // Top row at fx, and the bottom row minus the top row
  logic signed [RowW:0] corner_scaled;
  logic signed [RowW:0] row;
  logic signed [RowW:0] row_slope;
  logic [RowW-1:0] row_q;
  logic signed [RowW:0] row_slope_q;

  assign corner_scaled = {1'b0, corner_q, {SubW{1'b0}}};
  assign row           = corner_scaled + frac_u * slope_u_q;
  assign row_slope     = ((RowW + 1)'(slope_v_q) <<< SubW) + frac_u * twist_q;

  always_ff @(posedge clk_i) begin
    if (corner_valid_i) begin
      row_q       <= row[RowW-1:0];
      row_slope_q <= row_slope;
    end
  end

  // Column at fy
  logic signed [QuadW:0] row_scaled;
  logic signed [QuadW:0] blend;
  logic [QuadW-1:0] quad_sum_q;

  assign row_scaled = {1'b0, row_q, {SubW{1'b0}}};
  assign blend      = row_scaled + frac_v * row_slope_q;

  always_ff @(posedge clk_i) begin
    if (row_valid_i) begin
      quad_sum_q <= blend[QuadW-1:0];
    end
  end

  // Level weight
  logic [TermW-1:0] term_q;

  always_ff @(posedge clk_i) begin
    if (quad_valid_i) begin
      term_q <= quad_sum_q * level_weight_i;
    end
  end

  assign term_o = term_q;

  // Assertions
`ifndef SYNTHESIS
  // Blends in range, which leaves the sign bits unused
  row_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) corner_valid_i |-> row >= 0);
  blend_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i |-> blend >= 0);
`endif

endmodule
