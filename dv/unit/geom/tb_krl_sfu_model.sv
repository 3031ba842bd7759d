// Behavioural SFU log2 lanes with the fixed SFU latency
module tb_krl_sfu_model
  import krl_pkg::*;
  import krl_geom_ref_pkg::*;
#(
    parameter int unsigned Lanes = 1
) (
    input  logic                     clk_i,
    input  krl_sfu_req_t [Lanes-1:0] req_i,
    output krl_sfu_rsp_t [Lanes-1:0] rsp_o
);

  krl_sfu_rsp_t [Lanes-1:0] pipe_q[SfuLat];

  function automatic krl_sfu_rsp_t evaluate(krl_sfu_req_t req);
    krl_sfu_rsp_t rsp;
    real value;
    rsp = '0;
    rsp.valid = req.valid;
    rsp.is_zero = req.operand[XfFracW+:XfExpW] == '0;
    rsp.is_inf = req.operand[XfFracW+:XfExpW] == '1;
    if (rsp.is_zero) begin
      rsp.log2 = {1'b1, {(LogW - 1) {1'b0}}};
    end else begin
      value = log2_real(xf_to_real(req.operand)) * (2.0 ** LogFrac);
      rsp.log2 = LogW'($rtoi(value + (value < 0.0 ? -0.5 : 0.5)));
    end
    return rsp;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      pipe_q[0][l] <= evaluate(req_i[l]);
    end
    for (int s = 1; s < SfuLat; s++) begin
      pipe_q[s] <= pipe_q[s-1];
    end
  end

  assign rsp_o = pipe_q[SfuLat-1];

endmodule
