// Texture sampler level start line
//
// Level i of a texture takes 2^(max(0, a - i) + max(0, b - i)) lines, with a and b the log2
// tile counts of level 0 across and down. While both terms are positive the counts are
// powers of four, then powers of two, then one line per level, so the lines before level l
// are two bit masks and a small count. We form the masks from comparisons, add the count and
// then the base, in stages that load together on en_i, and the start line leaves four clocks
// after the quad enters.
module krl_smp_level
  import krl_smp_pkg::*;
(
    input logic clk_i,
    input logic en_i,

    input logic           [ LogSizeW-1:0] log2_width_i,
    input logic           [ LogSizeW-1:0] log2_height_i,
    input logic           [MipLevelW-1:0] level_i,
    input krl_smp_texel_e                 texel_size_i,
    input logic           [LineAddrW-1:0] base_line_i,

    output logic [LineAddrW-1:0] start_line_o
);

  // Lines before the last level stay below 4/3 * 2^20 + 13
  localparam int unsigned MaskW = 2 * (LogSizeMax - 2) + 1;
  localparam int unsigned PosW = $clog2(MaskW + 2);
  localparam int unsigned TileLogW = LogSizeW + 1;  // signed, -3 to 10

  // Tile counts of level 0
  logic signed [ TileLogW-1:0] across;
  logic signed [ TileLogW-1:0] down;
  logic signed [ TileLogW-1:0] tiles_min;
  logic signed [ TileLogW-1:0] tiles_max;
  logic        [ LogSizeW-1:0] both_end;  // levels with both terms positive
  logic        [ LogSizeW-1:0] one_end;  // levels with one term positive
  logic        [ LogSizeW-1:0] both_levels;
  logic        [ LogSizeW-1:0] one_levels;

  // Stage 1: bit ranges of the masks
  logic        [     PosW-1:0] quad_high_1_q;
  logic        [     PosW-1:0] quad_low_1_q;
  logic        [     PosW-1:0] pair_high_1_q;
  logic        [     PosW-1:0] pair_low_1_q;
  logic        [MipLevelW-1:0] single_1_q;
  logic        [LineAddrW-1:0] base_1_q;

  // Stage 2: masks
  logic        [    MaskW-1:0] mask;
  logic        [    MaskW-1:0] mask_2_q;
  logic        [MipLevelW-1:0] single_2_q;
  logic        [LineAddrW-1:0] base_2_q;

  // Stage 3 and 4: sums
  logic        [      MaskW:0] lines_3_q;
  logic        [LineAddrW-1:0] base_3_q;

  // Stage 1
  assign across = TileLogW'(log2_width_i) - TileLogW'(smp_tile_log2_width(texel_size_i));
  assign down = TileLogW'(log2_height_i) - TileLogW'(smp_tile_log2_height(texel_size_i));
  assign tiles_min = across < down ? across : down;
  assign tiles_max = across < down ? down : across;
  assign both_end = tiles_min > 0 ? LogSizeW'(tiles_min) : '0;
  assign one_end = tiles_max > 0 ? LogSizeW'(tiles_max) : '0;
  assign both_levels = LogSizeW'(level_i) < both_end ? LogSizeW'(level_i) : both_end;
  assign one_levels = LogSizeW'(level_i) < one_end ? LogSizeW'(level_i) : one_end;

  // Level i < both_end takes 2^(a + b - 2i) lines, level i < one_end then 2^(one_end - i),
  // and every later level one line
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      quad_high_1_q <= PosW'(both_end) + PosW'(one_end);
      quad_low_1_q  <= PosW'(both_end) + PosW'(one_end) + PosW'(2) - PosW'({both_levels, 1'b0});
      pair_high_1_q <= PosW'(one_end) - PosW'(both_end);
      pair_low_1_q  <= PosW'(one_end) - PosW'(one_levels) + PosW'(1);
      single_1_q    <= LogSizeW'(level_i) > one_end ? level_i - MipLevelW'(one_end) : '0;
      base_1_q      <= base_line_i;
    end
  end

  // Stage 2
  always_comb begin
    for (int unsigned bit_pos = 0; bit_pos < MaskW; bit_pos++) begin
      mask[bit_pos] = (PosW'(bit_pos) <= quad_high_1_q && PosW'(bit_pos) >= quad_low_1_q &&
                       bit_pos[0] == quad_high_1_q[0]) ||
          (PosW'(bit_pos) <= pair_high_1_q && PosW'(bit_pos) >= pair_low_1_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      mask_2_q   <= mask;
      single_2_q <= single_1_q;
      base_2_q   <= base_1_q;
    end
  end

  // Stage 3 and 4
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      lines_3_q <= (MaskW + 1)'(mask_2_q) + (MaskW + 1)'(single_2_q);
      base_3_q <= base_2_q;
      start_line_o <= base_3_q + LineAddrW'(lines_3_q);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // The masks do not overlap
  mask_disjoint_a :
  assert property (@(posedge clk_i) en_i |=> quad_low_1_q > pair_high_1_q ||
    quad_low_1_q > quad_high_1_q || pair_low_1_q > pair_high_1_q);
`endif

endmodule
