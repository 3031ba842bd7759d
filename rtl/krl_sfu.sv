// Special-function unit: independent lanes at a fixed latency
module krl_sfu
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    parameter int unsigned NumLanes = sfu_num_lanes(Cfg),
    parameter type req_t = krl_sfu_req_t,
    parameter type rsp_t = krl_sfu_rsp_t
) (
    input  logic                clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  req_t [NumLanes-1:0] req_i,
    output rsp_t [NumLanes-1:0] rsp_o
);

  // Lane owners and their functions are fixed by the configuration
  if (NumLanes != sfu_num_lanes(Cfg)) begin : g_lane_count_check
    $error("krl_sfu: NumLanes does not match the configuration");
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    krl_sfu_lane #(
        .Ops  (sfu_lane_ops(Cfg, lane)),
        .req_t(req_t),
        .rsp_t(rsp_t)
    ) u_lane (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (req_i[lane]),
        .rsp_o (rsp_o[lane])
    );
  end

endmodule
