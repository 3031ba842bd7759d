// Sampler address unit cover points: every wrap mode at both edges of each axis
module krl_smp_addr_cover
  import krl_smp_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         valid,
    input logic signed   [        31:0] texel_u,
    input logic          [LogSizeW-1:0] size_u,
    input krl_smp_wrap_e                wrap_u,
    input logic                         far_u,
    input logic signed   [        31:0] texel_v,
    input logic          [LogSizeW-1:0] size_v,
    input krl_smp_wrap_e                wrap_v,
    input logic                         far_v
);

  // The quad's texels x0 and x0 + 1 straddle the low edge (x0 = -1) or the high edge
  // (x0 = W - 1) of the level before the wrap
  logic low_u;
  logic high_u;
  logic low_v;
  logic high_v;

  assign low_u  = valid && !far_u && texel_u == -1;
  assign high_u = valid && !far_u && texel_u == (32'sd1 <<< size_u) - 1;
  assign low_v  = valid && !far_v && texel_v == -1;
  assign high_v = valid && !far_v && texel_v == (32'sd1 <<< size_v) - 1;

  // Probes off the centre with a step of 2^15 texels or more, which the axis keeps as a
  // direction only
  far_u_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid && far_u);
  far_v_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid && far_v);

  // Axis u
  u_repeat_low_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) low_u && wrap_u == KrlSmpRepeat);
  u_repeat_high_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) high_u && wrap_u == KrlSmpRepeat);
  u_mirror_low_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) low_u && wrap_u == KrlSmpMirror);
  u_mirror_high_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) high_u && wrap_u == KrlSmpMirror);
  u_edge_low_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) low_u && wrap_u == KrlSmpEdge);
  u_edge_high_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) high_u && wrap_u == KrlSmpEdge);
  u_border_low_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) low_u && wrap_u == KrlSmpBorder);
  u_border_high_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) high_u && wrap_u == KrlSmpBorder);

  // Axis v
  v_repeat_low_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) low_v && wrap_v == KrlSmpRepeat);
  v_repeat_high_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) high_v && wrap_v == KrlSmpRepeat);
  v_mirror_low_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) low_v && wrap_v == KrlSmpMirror);
  v_mirror_high_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) high_v && wrap_v == KrlSmpMirror);
  v_edge_low_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) low_v && wrap_v == KrlSmpEdge);
  v_edge_high_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) high_v && wrap_v == KrlSmpEdge);
  v_border_low_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) low_v && wrap_v == KrlSmpBorder);
  v_border_high_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) high_v && wrap_v == KrlSmpBorder);

endmodule
