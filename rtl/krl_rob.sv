// Reorder buffer: per-warp in-order retirement of finished hits
//
// Results land in a tag-indexed RAM in any order, and the warp lists pick one
// warp head that is done each clock. The pick reads the result and lane RAMs,
// and the next cycle frees the tag and pushes the assembled response into a
// small output queue. Picks are held back by a credit count that covers the
// queue and the read in flight, so backpressure only stops retirement.
module krl_rob
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    parameter type hit_rsp_t = krl_hit_rsp_t,
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned TagW = tag_w(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Append from the intake
    input logic             append_valid_i,
    input logic [ TagW-1:0] append_tag_i,
    input logic [WarpW-1:0] append_warp_i,
    input logic [LaneW-1:0] append_lane_i,

    // Result from the cone update
    input logic                   res_valid_i,
    input logic        [TagW-1:0] res_tag_i,
    input krl_result_t            res_i,

    // Dispatch hint and tag return
    output logic [NumTags-1:0] head_o,
    output logic               free_valid_o,
    output logic [   TagW-1:0] free_tag_o,

    // Hit response
    output logic     rsp_valid_o,
    input  logic     rsp_ready_i,
    output hit_rsp_t rsp_o
);

  // Three entries let the queue drain one response per clock while the next
  // pick is already reading.
  localparam int unsigned OutDepth = 3;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  localparam int unsigned ResultW = result_row_w(Cfg);

  // The lists order hits by the warp's low bits, so the lane row also keeps
  // the warp bits above them for the response.
  localparam int unsigned WarpIdxW = warp_idx_w(Cfg);
  localparam int unsigned WarpHighW = WarpW - WarpIdxW;
  localparam int unsigned LaneRowW = LaneW + WarpHighW;

  logic                       pick_valid;
  logic        [   WarpW-1:0] pick_warp;
  logic        [    TagW-1:0] pick_tag;
  logic                       pick_enable;

  logic                       read_valid_q;
  logic        [    TagW-1:0] read_tag_q;
  logic        [ ResultW-1:0] result_rd;
  logic                       bypass_q;
  logic        [ ResultW-1:0] res_row;
  logic        [ ResultW-1:0] res_hold_q;
  logic        [   LaneW-1:0] lane_rd;
  logic        [LaneRowW-1:0] lane_row;
  logic        [LaneRowW-1:0] lane_row_rd;
  logic        [   WarpW-1:0] rsp_warp;
  krl_result_t                result;
  hit_rsp_t                   rsp_in;

  logic        [ CreditW-1:0] used_q;
  logic                       queue_full;
  logic                       queue_empty;
  logic                       pop;

  // A build with fewer warps reads only the list index bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   WarpW-1:0] read_warp_q;
  /* verilator lint_on UNUSEDSIGNAL */

  krl_warp_lists #(
      .Cfg(Cfg)
  ) u_lists (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append_valid_i),
      .append_tag_i  (append_tag_i),
      .append_warp_i (append_warp_i),
      .res_valid_i   (res_valid_i),
      .res_tag_i     (res_tag_i),
      .pick_enable_i (pick_enable),
      .pick_valid_o  (pick_valid),
      .pick_warp_o   (pick_warp),
      .pick_tag_o    (pick_tag),
      .head_o        (head_o)
  );

  // Result and lane rows, the result holding the fields of this build only
  assign res_row = ResultW'(result_row_pack(Cfg, res_i));

  if (ResultRowMaxW != $bits(krl_result_t)) begin : gen_bad_result_row
    $error("krl_rob: the result field groups do not cover the result");
  end

  krl_ram_1r1w #(
      .Depth(NumTags),
      .Width(ResultW)
  ) u_result_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (res_valid_i),
      .wr_addr_i(res_tag_i),
      .wr_data_i(res_row),
      .rd_en_i  (pick_valid),
      .rd_addr_i(pick_tag),
      .rd_data_o(result_rd)
  );

  krl_ram_1r1w #(
      .Depth(NumTags),
      .Width(LaneRowW)
  ) u_lane_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (append_valid_i),
      .wr_addr_i(append_tag_i),
      .wr_data_i(lane_row),
      .rd_en_i  (pick_valid),
      .rd_addr_i(pick_tag),
      .rd_data_o(lane_row_rd)
  );

  assign lane_rd = lane_row_rd[LaneW-1:0];

  // Warp of the response
  if (WarpHighW == 0) begin : gen_warp_listed
    assign lane_row = append_lane_i;
    assign rsp_warp = read_warp_q;
  end else begin : gen_warp_split
    assign lane_row = {append_warp_i[WarpW-1:WarpIdxW], append_lane_i};
    assign rsp_warp = {lane_row_rd[LaneRowW-1:LaneW], read_warp_q[WarpIdxW-1:0]};
  end

  // Read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_warp_q  <= '0;
      read_tag_q   <= '0;
    end else begin
      read_valid_q <= pick_valid;
      if (pick_valid) begin
        read_warp_q <= pick_warp;
        read_tag_q  <= pick_tag;
      end
    end
  end

  // The tag goes back from the read stage, which keeps the pick's compare
  // against the result tag off the path into the tag allocator.
  assign free_valid_o = read_valid_q;
  assign free_tag_o   = read_tag_q;

  // Result bypass
  // A head can be picked in the cycle its result is written, when the RAM
  // still returns the old row, so we keep the written row for the read stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= pick_valid && res_valid_i && res_tag_i == pick_tag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_i) begin
      res_hold_q <= res_row;
    end
  end

  // Response assembly
  assign result = result_row_unpack(Cfg, ResultRowMaxW'(bypass_q ? res_hold_q : result_rd));

  always_comb begin
    rsp_in           = '0;
    rsp_in.warp      = rsp_warp;
    rsp_in.lane      = lane_rd;
    rsp_in.status    = result.status;
    rsp_in.lod       = result.lod;
    rsp_in.lod_minor = result.lod_minor;
    rsp_in.axis_u    = result.axis_u;
    rsp_in.axis_v    = result.axis_v;
    rsp_in.w_out     = result.w_out;
    rsp_in.gamma_out = result.gamma_out;
  end

  // Output queue
  krl_fifo #(
      .Depth (OutDepth),
      .data_t(hit_rsp_t)
  ) u_out_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_valid_q),
      .data_i (rsp_in),
      .full_o (queue_full),
      .pop_i  (pop),
      .data_o (rsp_o),
      .empty_o(queue_empty)
  );

  assign rsp_valid_o = !queue_empty;
  assign pop = rsp_valid_o && rsp_ready_i;

  // Credits for the queue and the read in flight
  assign pick_enable = used_q < CreditW'(OutDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else if (pick_valid && !pop) begin
      used_q <= used_q + 1'b1;
    end else if (pop && !pick_valid) begin
      used_q <= used_q - 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NumTags-1:0] owned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      if (free_valid_o) begin
        owned_q[free_tag_o] <= 1'b0;
      end
      if (append_valid_i) begin
        owned_q[append_tag_i] <= 1'b1;
      end
    end
  end

  append_unowned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    append_valid_i |-> !owned_q[append_tag_i]);
  res_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i |-> owned_q[res_tag_i]);
  pick_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid |-> owned_q[pick_tag]);
  rsp_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));
  queue_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_q |-> !queue_full);
  credit_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(used_q) <= OutDepth);
  pick_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid |-> pick_enable);

  // Credits held by the queue and the read stage
  credit_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    used_q == CreditW'(u_out_queue.count_q) + CreditW'(read_valid_q));
  read_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_q |-> owned_q[read_tag_q]);
  bypass_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_q |-> read_valid_q);
`endif

endmodule
