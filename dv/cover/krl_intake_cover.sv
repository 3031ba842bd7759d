// Intake cover points: tag occupancy and the FP32 classes of every hit field
module krl_intake_cover
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    localparam int unsigned NumTags = Cfg.num_tags
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      accept,
    input krl_pos_in_t               raw_pos,
    input logic        [NumTags-1:0] allocated_q
);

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

  // Tags
  all_tags_in_use_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) allocated_q == '1);

  // FP32 classes of the accepted hit, per field
  w_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.w));
  w_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.w));
  w_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.w));
  w_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.w));
  w_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.w));
  gamma_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.gamma));
  gamma_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.gamma));
  gamma_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.gamma));
  gamma_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.gamma));
  gamma_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.gamma));
  t_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.t));
  t_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.t));
  t_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.t));
  t_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.t));
  t_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.t));
  dir_x_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.dir[0]));
  dir_x_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.dir[0]));
  dir_x_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.dir[0]));
  dir_x_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.dir[0]));
  dir_x_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.dir[0]));
  dir_y_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.dir[1]));
  dir_y_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.dir[1]));
  dir_y_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.dir[1]));
  dir_y_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.dir[1]));
  dir_y_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.dir[1]));
  dir_z_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.dir[2]));
  dir_z_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.dir[2]));
  dir_z_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.dir[2]));
  dir_z_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.dir[2]));
  dir_z_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.dir[2]));
  p0_x_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.pos[0][0]));
  p0_x_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.pos[0][0]));
  p0_x_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.pos[0][0]));
  p0_x_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.pos[0][0]));
  p0_x_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.pos[0][0]));
  p0_y_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.pos[0][1]));
  p0_y_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.pos[0][1]));
  p0_y_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.pos[0][1]));
  p0_y_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.pos[0][1]));
  p0_y_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.pos[0][1]));
  p0_z_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.pos[0][2]));
  p0_z_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.pos[0][2]));
  p0_z_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.pos[0][2]));
  p0_z_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.pos[0][2]));
  p0_z_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.pos[0][2]));
  p1_x_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.pos[1][0]));
  p1_x_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.pos[1][0]));
  p1_x_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.pos[1][0]));
  p1_x_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.pos[1][0]));
  p1_x_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.pos[1][0]));
  p1_y_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.pos[1][1]));
  p1_y_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.pos[1][1]));
  p1_y_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.pos[1][1]));
  p1_y_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.pos[1][1]));
  p1_y_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.pos[1][1]));
  p1_z_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.pos[1][2]));
  p1_z_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.pos[1][2]));
  p1_z_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.pos[1][2]));
  p1_z_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.pos[1][2]));
  p1_z_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.pos[1][2]));
  p2_x_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.pos[2][0]));
  p2_x_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.pos[2][0]));
  p2_x_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.pos[2][0]));
  p2_x_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.pos[2][0]));
  p2_x_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.pos[2][0]));
  p2_y_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.pos[2][1]));
  p2_y_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.pos[2][1]));
  p2_y_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.pos[2][1]));
  p2_y_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.pos[2][1]));
  p2_y_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.pos[2][1]));
  p2_z_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_nan(raw_pos.pos[2][2]));
  p2_z_pos_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_pos_inf(raw_pos.pos[2][2]));
  p2_z_neg_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_neg_inf(raw_pos.pos[2][2]));
  p2_z_denormal_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_denormal(raw_pos.pos[2][2]));
  p2_z_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && is_zero(raw_pos.pos[2][2]));

endmodule
