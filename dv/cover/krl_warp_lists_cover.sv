// Warp list cover points
module krl_warp_lists_cover
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    localparam int unsigned NumWarps = Cfg.num_warps
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [NumWarps-1:0] grant,
    input logic [NumWarps-1:0] append_hit,
    input logic [NumWarps-1:0] second_valid
);

  // Append to a warp whose only tag retires in the same cycle
  append_at_only_retire_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (grant & append_hit & ~second_valid) != '0);

endmodule
