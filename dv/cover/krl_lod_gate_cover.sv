// Geometry-LOD gate cover points
module krl_lod_gate_cover
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    parameter int unsigned KeyW = 32,
    localparam int unsigned NumLevels = Cfg.num_levels,
    localparam int unsigned LevelCountW = $clog2(Cfg.num_levels + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           accept,
    input fp32_t                          query_w,
    input fp32_t                          query_gamma,
    input fp32_t                          query_t,
    input logic                           rsp_valid,
    input logic         [     LevelW-1:0] rsp_level,
    input krl_qstatus_e                   rsp_status,
    input logic                           pick_valid,
    input logic         [LevelCountW-1:0] pick_levels,
    input krl_qstatus_e                   pick_status,
    input logic         [     LevelW-1:0] pick,
    input logic                           compare_valid,
    input logic                           query_ok,
    input logic                           scaled_inf,
    input logic         [LevelCountW-1:0] compare_levels,
    input logic                           scaled_in_range,
    input logic         [       KeyW-1:0] scaled_key,
    input fp32_t        [  NumLevels-1:0] table_row
);

  localparam int unsigned FracW = 23;

  // The sign does not change these classes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_nan(fp32_t value);
    return (&value[30:23]) && (|value[22:0]);
  endfunction

  function automatic logic is_pos_inf(fp32_t value);
    return value == 32'h7f80_0000;
  endfunction

  function automatic logic is_neg_inf(fp32_t value);
    return value == 32'hff80_0000;
  endfunction

  function automatic logic is_denormal(fp32_t value);
    return value[30:23] == '0 && (|value[22:0]);
  endfunction

  function automatic logic is_zero(fp32_t value);
    return value[30:0] == '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NumLevels-1:0] level_tie;

  // A positive finite level error whose key equals the scaled width, so the level fails
  always_comb begin
    for (int unsigned level = 0; level < NumLevels; level++) begin
      logic [KeyW-1:0] error_key;
      error_key = {table_row[level][30:23], table_row[level][FracW-1:0], 1'b0};
      level_tie[level] = LevelCountW'(level) < compare_levels && !table_row[level][31]
          && table_row[level][30:23] != '0 && !(&table_row[level][30:23])
          && scaled_in_range && error_key == scaled_key;
    end
  end

  // FP32 classes of the accepted query, per field
  query_w_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(query_w));
  query_w_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(query_w));
  query_w_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(query_w));
  query_w_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(query_w));
  query_w_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(query_w));
  query_gamma_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(query_gamma));
  query_gamma_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(query_gamma));
  query_gamma_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(query_gamma));
  query_gamma_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(query_gamma));
  query_gamma_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(query_gamma));
  query_t_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(query_t));
  query_t_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(query_t));
  query_t_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(query_t));
  query_t_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(query_t));
  query_t_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(query_t));

  // Answers
  level_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid && rsp_status == KrlQStOk && rsp_level == '0);
  level_top_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pick_valid && pick_status == KrlQStOk && pick_levels > 1
      && LevelCountW'(pick) == pick_levels - 1'b1);
  level_tie_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    compare_valid && query_ok && !scaled_inf && level_tie != '0);

endmodule
