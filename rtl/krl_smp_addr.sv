// Texture sampler address unit
//
// Every quad runs through the two axis pipelines and the level start in parallel, then we
// place its four texels in their tiles, banks and line entries and gather its lines by tag
// bank, so one quad leaves per clock, six clocks after it enters. The stages load together
// whenever the output skid has room, which keeps the stall from the tags on one flop.
module krl_smp_addr
  import krl_smp_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgDefault
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                in_valid_i,
    output logic                in_ready_o,
    input  krl_smp_probe_quad_t in_i,

    output logic               out_valid_o,
    input  logic               out_ready_i,
    output krl_smp_addr_quad_t out_o
);

  localparam int unsigned Stages = 5;  // before the output register
  localparam int unsigned AxisStages = 4;
  localparam int unsigned CoordW = LogSizeMax;
  localparam int unsigned TileW = LogSizeMax - 2;
  localparam int unsigned LineOffsetW = 2 * TileW;
  localparam int unsigned TileLogW = 2;
  localparam int unsigned CfgLineW = Cfg.addr_w - LineBytesW;
  localparam logic [LineAddrW-1:0] LineMask = LineAddrW'((64'(1) << CfgLineW) - 1);

  // Quad fields beside the axis pipelines
  typedef struct packed {
    krl_smp_quad_tag_t tag;
    krl_smp_texel_e    texel_size;
  } carry_t;

  // Stage 5: texels placed, lines by tag bank before the start is added
  typedef struct packed {
    krl_smp_quad_tag_t                    tag;
    krl_smp_texel_map_t                   texels;
    krl_smp_texel_e                       texel_size;
    logic [NumBanks-1:0]                  line_valid;
    logic [NumBanks-1:0][LineOffsetW-1:0] line_offset;
    logic [LineAddrW-1:0]                 start_line;
  } placed_t;

  logic                                                 advance;
  logic               [      Stages:1]                  valid_q;
  carry_t             [  AxisStages:1]                  carry_q;
  placed_t                                              placed_q;
  placed_t                                              placed;
  krl_smp_addr_quad_t                                   quad;

  logic                                                 out_valid_q;
  krl_smp_addr_quad_t                                   out_q;
  logic                                                 skid_valid_q;
  krl_smp_addr_quad_t                                   skid_q;
  logic                                                 out_free;
  logic                                                 push;

  // Axis and level results
  logic               [  LogSizeW-1:0]                  level_w;
  logic               [  LogSizeW-1:0]                  level_h;
  logic               [    CoordW-1:0]                  x_a;
  logic               [    CoordW-1:0]                  x_b;
  logic               [    CoordW-1:0]                  y_a;
  logic               [    CoordW-1:0]                  y_b;
  logic                                                 x_border_a;
  logic                                                 x_border_b;
  logic                                                 y_border_a;
  logic                                                 y_border_b;
  logic               [      SubW-1:0]                  frac_u;
  logic               [      SubW-1:0]                  frac_v;
  logic               [ LineAddrW-1:0]                  start_line;

  // Texel placement
  logic               [  TileLogW-1:0]                  tile_w;
  logic               [  TileLogW-1:0]                  tile_h;
  logic               [  LogSizeW-1:0]                  across_log2;
  logic               [QuadTexels-1:0][     CoordW-1:0] texel_x;
  logic               [QuadTexels-1:0][     CoordW-1:0] texel_y;
  logic               [QuadTexels-1:0][      TileW-1:0] tile_x;
  logic               [QuadTexels-1:0][      TileW-1:0] tile_y;
  logic               [QuadTexels-1:0][LineOffsetW-1:0] texel_offset;
  logic               [QuadTexels-1:0]                  texel_border;
  logic                                                 status_ok;

  // Stall: every stage loads when the output skid is empty
  assign advance = !skid_valid_q;
  assign in_ready_o = advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-1:1], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      carry_q[1].tag        <= in_i.tag;
      carry_q[1].texel_size <= smp_texel_size(in_i.tag.format);
      for (int unsigned stage = 2; stage <= AxisStages; stage++) begin
        carry_q[stage] <= carry_q[stage-1];
      end
    end
  end

  // Stages 1 to 4: axes and level start
  krl_smp_axis u_axis_u (
      .clk_i       (clk_i),
      .en_i        (advance),
      .log2_size_i (in_i.log2_width),
      .level_i     (in_i.level),
      .wrap_i      (in_i.wrap_u),
      .center_i    (in_i.center_u),
      .probe_i     (in_i.probe),
      .step_i      (in_i.step_u),
      .log2_level_o(level_w),
      .coord_a_o   (x_a),
      .coord_b_o   (x_b),
      .border_a_o  (x_border_a),
      .border_b_o  (x_border_b),
      .frac_o      (frac_u)
  );

  krl_smp_axis u_axis_v (
      .clk_i       (clk_i),
      .en_i        (advance),
      .log2_size_i (in_i.log2_height),
      .level_i     (in_i.level),
      .wrap_i      (in_i.wrap_v),
      .center_i    (in_i.center_v),
      .probe_i     (in_i.probe),
      .step_i      (in_i.step_v),
      .log2_level_o(level_h),
      .coord_a_o   (y_a),
      .coord_b_o   (y_b),
      .border_a_o  (y_border_a),
      .border_b_o  (y_border_b),
      .frac_o      (frac_v)
  );

  krl_smp_level u_level (
      .clk_i        (clk_i),
      .en_i         (advance),
      .log2_width_i (in_i.log2_width),
      .log2_height_i(in_i.log2_height),
      .level_i      (in_i.level),
      .texel_size_i (smp_texel_size(in_i.tag.format)),
      .base_line_i  (in_i.base_line),
      .start_line_o (start_line)
  );

  // Stage 5: tiles, banks and entries of the texels (x0, y0), (x0 + 1, y0), (x0, y0 + 1)
  // and (x0 + 1, y0 + 1)
  assign status_ok = carry_q[AxisStages].tag.status == KrlSmpStOk;
  assign tile_w = smp_tile_log2_width(carry_q[AxisStages].texel_size);
  assign tile_h = smp_tile_log2_height(carry_q[AxisStages].texel_size);
  assign across_log2 = level_w > LogSizeW'(tile_w) ? level_w - LogSizeW'(tile_w) : '0;

  always_comb begin
    placed               = '0;
    placed.tag           = carry_q[AxisStages].tag;
    placed.texel_size    = carry_q[AxisStages].texel_size;
    placed.start_line    = start_line;
    placed.texels.frac_u = frac_u;
    placed.texels.frac_v = frac_v;

    for (int unsigned texel = 0; texel < QuadTexels; texel++) begin
      texel_x[texel] = texel[0] ? x_b : x_a;
      texel_y[texel] = texel[1] ? y_b : y_a;
      texel_border[texel] = !status_ok || (texel[0] ? x_border_b : x_border_a) ||
          (texel[1] ? y_border_b : y_border_a);
      tile_x[texel] = TileW'(texel_x[texel] >> tile_w);
      tile_y[texel] = TileW'(texel_y[texel] >> tile_h);
      texel_offset[texel] = (LineOffsetW'(tile_y[texel]) << across_log2) |
          LineOffsetW'(tile_x[texel]);

      placed.texels.border[texel] = texel_border[texel];
      placed.texels.tag_bank[texel] = {tile_y[texel][0], tile_x[texel][0]};
      placed.texels.data_bank[texel] = {texel_y[texel][0], texel_x[texel][0]};
      // Entry (ty >> 1) * 2^tw / 2 + (tx >> 1) within the tile
      placed.texels.entry[texel] = EntryW'(
          ((texel_y[texel] & ((CoordW'(1) << tile_h) - 1'b1)) >> 1) << (tile_w - 1'b1)) |
          EntryW'((texel_x[texel] & ((CoordW'(1) << tile_w) - 1'b1)) >> 1);
    end

    // Lines by tag bank, from the first texel in each, because texels that share a tag bank
    // share a tile
    for (int texel = QuadTexels - 1; texel >= 0; texel--) begin
      if (!texel_border[texel]) begin
        placed.line_valid[placed.texels.tag_bank[texel]]  = 1'b1;
        placed.line_offset[placed.texels.tag_bank[texel]] = texel_offset[texel];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      placed_q <= placed;
    end
  end

  // Stage 6: line addresses, which wrap at the top of the address space
  always_comb begin
    quad            = '0;
    quad.tag        = placed_q.tag;
    quad.texels     = placed_q.texels;
    quad.texel_size = placed_q.texel_size;
    quad.line_valid = placed_q.line_valid;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      quad.line_addr[bank] = (placed_q.start_line + LineAddrW'(placed_q.line_offset[bank])) &
          LineMask;
    end
  end

  // Output skid
  assign out_free = !out_valid_q || out_ready_i;
  assign push = valid_q[Stages] && advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      if (skid_valid_q) begin
        out_q <= skid_q;
      end else if (push) begin
        out_q <= quad;
      end
    end else if (push) begin
      skid_q <= quad;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  // Assertions
`ifndef SYNTHESIS
  logic [LogSizeW-1:0] in_level_w;
  logic [LogSizeW-1:0] in_level_h;
  int                  in_shift_u;
  int                  in_shift_v;

  assign in_level_w = in_i.log2_width > LogSizeW'(in_i.level) ?
      in_i.log2_width - LogSizeW'(in_i.level) : '0;
  assign in_level_h = in_i.log2_height > LogSizeW'(in_i.level) ?
      in_i.log2_height - LogSizeW'(in_i.level) : '0;
  assign in_shift_u = StepPlaceMax - int'(in_i.step_u.exp) - int'(in_level_w);
  assign in_shift_v = StepPlaceMax - int'(in_i.step_v.exp) - int'(in_level_h);

  out_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !out_valid_o);
  in_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ));
  out_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));

  // Fields of a quad that reads memory
  in_fields_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_i.tag.status == KrlSmpStOk |->
      in_i.log2_width <= LogSizeW'(LogSizeMax) && in_i.log2_height <= LogSizeW'(LogSizeMax) &&
      in_i.probe != ProbeW'(-int'(ProbesMax)) &&
      in_shift_u >= 0 && in_shift_u <= StepShiftMax &&
      in_shift_v >= 0 && in_shift_v <= StepShiftMax);

  // Axis results, checked here because the axis stages carry no valid
  for (genvar axis = 0; axis < 2; axis++) begin : g_axis_checks
    logic [CoordW-1:0] coord_a;
    logic [CoordW-1:0] coord_b;
    logic [CoordW-1:0] coord_mask;
    logic border_a;
    logic border_b;

    assign coord_a = axis == 0 ? x_a : y_a;
    assign coord_b = axis == 0 ? x_b : y_b;
    assign coord_mask = (CoordW'(1) << (axis == 0 ? level_w : level_h)) - 1'b1;
    assign border_a = axis == 0 ? x_border_a : y_border_a;
    assign border_b = axis == 0 ? x_border_b : y_border_b;

    adjacent_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[AxisStages] && !border_a && !border_b |->
        coord_a == coord_b || coord_b == ((coord_a + 1'b1) & coord_mask) ||
        coord_a == ((coord_b + 1'b1) & coord_mask));
  end

  // Texels inside the level, distinct lines in distinct tag banks, and one texel per data
  // bank
  for (genvar texel = 0; texel < QuadTexels; texel++) begin : g_texel_checks
    texel_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[AxisStages] && !texel_border[texel] |->
        texel_x[texel] <= (CoordW'(1) << level_w) - 1'b1 &&
        texel_y[texel] <= (CoordW'(1) << level_h) - 1'b1 &&
        32'(placed.texels.entry[texel]) < (1 << (tile_w + tile_h - 2)));

    for (genvar other = texel + 1; other < QuadTexels; other++) begin : g_pair
      tag_bank_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[AxisStages] && !texel_border[texel] && !texel_border[other] |->
          (placed.texels.tag_bank[texel] == placed.texels.tag_bank[other]) ==
          (texel_offset[texel] == texel_offset[other]));
      data_bank_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[AxisStages] && !texel_border[texel] && !texel_border[other] &&
        placed.texels.data_bank[texel] == placed.texels.data_bank[other] |->
          texel_x[texel] == texel_x[other] && texel_y[texel] == texel_y[other]);
    end
  end

  screened_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_o.tag.status != KrlSmpStOk |->
      out_o.line_valid == '0 && out_o.texels.border == '1);
  border_lines_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_o.texels.border == '1 |-> out_o.line_valid == '0);

  // Quads inside: the stages and the output skid
  int unsigned quads_in;
  int unsigned quads_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quads_in  <= 0;
      quads_out <= 0;
    end else begin
      quads_in  <= quads_in + 32'(in_valid_i && in_ready_o);
      quads_out <= quads_out + 32'(out_valid_o && out_ready_i);
    end
  end

  occupancy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quads_in - quads_out == 32'($countones(
      valid_q
  )) + 32'(out_valid_q) + 32'(skid_valid_q));
`endif

endmodule
