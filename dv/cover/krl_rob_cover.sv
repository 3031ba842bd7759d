// Reorder buffer cover points
module krl_rob_cover
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    localparam int unsigned NumWarps = Cfg.num_warps,
    localparam int unsigned CountW = $clog2(Cfg.num_tags + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               append_valid_i,
    input logic [  WarpW-1:0] append_warp_i,
    input logic               free_valid_o,
    input logic [  WarpW-1:0] read_warp_q,
    input logic               rsp_valid_o,
    input logic               rsp_ready_i,
    input logic [StatusW-1:0] rsp_status,
    input logic               queue_full
);

  // A full warp of lanes
  localparam logic [CountW-1:0] WarpLanes = CountW'(2 ** LaneW);

  logic [CountW-1:0] in_flight_q[NumWarps];
  logic [NumWarps-1:0] warp_full;
  logic retire;

  // Tags in flight per warp
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        in_flight_q[w] <= '0;
      end
    end else begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        case ({
          append_valid_i && append_warp_i == WarpW'(w), free_valid_o && read_warp_q == WarpW'(w)
        })
          2'b10:   in_flight_q[w] <= in_flight_q[w] + 1'b1;
          2'b01:   in_flight_q[w] <= in_flight_q[w] - 1'b1;
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      warp_full[w] = in_flight_q[w] == WarpLanes;
    end
  end

  assign retire = rsp_valid_o && rsp_ready_i;

  // Occupancy and backpressure
  warp_all_lanes_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) warp_full != '0);
  stalled_queue_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o && !rsp_ready_i && queue_full);

  // Status codes returned
  status_ok_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && rsp_status == KrlStOk);
  status_world_degen_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && rsp_status == KrlStWorldDegen);
  status_uv_degen_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && rsp_status == KrlStUvDegen);
  status_nan_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && rsp_status == KrlStErrNan);
  status_inf_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && rsp_status == KrlStErrInf);
  status_zero_dir_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && rsp_status == KrlStErrZeroDir);
  status_fetch_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && rsp_status == KrlStErrFetch);
  status_desc_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && rsp_status == KrlStErrDesc);
  status_record_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && rsp_status == KrlStErrRecord);

endmodule
