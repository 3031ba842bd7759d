// Cone update cover points: clamps, focus and degenerate areas
module krl_cone_update_cover
  import krl_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        in_valid_i,
    input krl_status_e status,
    input fp32_t       w_hit,
    input logic        s1_valid_q,
    input krl_status_e s1_status_q,
    input logic        s1_cd_zero_q,
    input logic        s1_nd_below_clamp,
    input logic        s2_valid_q,
    input logic        s2_forced,
    input krl_lod_t    lod_saturated,
    input krl_lod_t    s2_lod_min_q,
    input krl_lod_t    s2_lod_max_q
);

  logic s2_free;

  assign s2_free = s2_valid_q && !s2_forced;

  // λ clamps
  lod_lower_clamp_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s2_free && lod_saturated < s2_lod_min_q);
  lod_upper_clamp_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s2_free && lod_saturated > s2_lod_max_q);

  // Grazing hit held at the n·d clamp
  nd_clamp_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_status_q == KrlStOk && !s1_cd_zero_q && s1_nd_below_clamp);

  // Cone past its focus, so w_hit is negative
  past_focus_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && status == KrlStOk && w_hit[Fp32W-1] && w_hit[Fp32W-2:0] != '0);

  // Zero areas
  world_area_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && status == KrlStWorldDegen);
  uv_area_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && status == KrlStUvDegen);

endmodule
