// Reorder buffer proof harness
module krl_rob_formal
  import krl_pkg::*;
  import krl_formal_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgFormal,
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned NumWarps = Cfg.num_warps,
    localparam int unsigned TagW = tag_w(Cfg)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             append_valid_i,
    input logic [ TagW-1:0] append_tag_i,
    input logic [WarpW-1:0] append_warp_i,
    input logic             res_valid_i,
    input logic [ TagW-1:0] res_tag_i,
    input logic             rsp_ready_i
);

  // Sequence numbers count appends per warp. More hits than SeqW can name are never in flight,
  // because the tags, the read stage and the output queue hold at most NumTags + 4.
  localparam int unsigned SeqW = 4;
  localparam int unsigned WarpIdxW = $clog2(NumWarps);
  localparam int unsigned NumSeq = 2 ** SeqW;
  // Cycles a finished oldest hit of a warp waits for its response while the texture unit is ready
  localparam int unsigned RetireWaitMax = 2 * NumWarps + 2;
  localparam int unsigned WaitW = 4;

  typedef logic [SeqW-1:0] seq_t;

  logic         [  LaneW-1:0] append_lane;
  krl_result_t                res;
  logic         [NumTags-1:0] head;
  logic                       free_valid;
  logic         [   TagW-1:0] free_tag;
  logic                       rsp_valid;
  krl_hit_rsp_t               rsp;

  krl_rob #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append_valid_i),
      .append_tag_i  (append_tag_i),
      .append_warp_i (append_warp_i),
      .append_lane_i (append_lane),
      .res_valid_i   (res_valid_i),
      .res_tag_i     (res_tag_i),
      .res_i         (res),
      .head_o        (head),
      .free_valid_o  (free_valid),
      .free_tag_o    (free_tag),
      .rsp_valid_o   (rsp_valid),
      .rsp_ready_i   (rsp_ready_i),
      .rsp_o         (rsp)
  );

  // Reset first
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Shadow of every tag and warp
  logic [NumTags-1:0] owned_q;
  logic [NumTags-1:0] finished_q;
  logic [WarpIdxW-1:0] tag_warp_q[NumTags];
  seq_t tag_seq_q[NumTags];
  seq_t appended_q[NumWarps];
  seq_t returned_q[NumWarps];
  logic [NumSeq-1:0] seq_done_q[NumWarps];

  logic [WarpIdxW-1:0] append_warp;
  logic [WarpIdxW-1:0] res_warp;
  logic [WarpIdxW-1:0] rsp_warp;
  logic pop;

  assign append_warp = WarpIdxW'(append_warp_i);
  assign res_warp = tag_warp_q[res_tag_i];
  assign rsp_warp = WarpIdxW'(rsp.warp);
  assign pop = rsp_valid && rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q    <= '0;
      finished_q <= '0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        tag_warp_q[t] <= '0;
        tag_seq_q[t]  <= '0;
      end
      for (int unsigned w = 0; w < NumWarps; w++) begin
        appended_q[w] <= '0;
        returned_q[w] <= '0;
        seq_done_q[w] <= '0;
      end
    end else begin
      if (free_valid) begin
        owned_q[free_tag] <= 1'b0;
      end
      if (res_valid_i) begin
        finished_q[res_tag_i] <= 1'b1;
        seq_done_q[res_warp][tag_seq_q[res_tag_i]] <= 1'b1;
      end
      if (pop) begin
        returned_q[rsp_warp] <= returned_q[rsp_warp] + 1'b1;
        seq_done_q[rsp_warp][returned_q[rsp_warp]] <= 1'b0;
      end
      if (append_valid_i) begin
        owned_q[append_tag_i]    <= 1'b1;
        finished_q[append_tag_i] <= 1'b0;
        tag_warp_q[append_tag_i] <= append_warp;
        tag_seq_q[append_tag_i]  <= appended_q[append_warp];
        appended_q[append_warp]  <= appended_q[append_warp] + 1'b1;
      end
    end
  end

  // Each hit carries its warp and sequence number as lane and as result
  assign append_lane = LaneW'(appended_q[append_warp]);

  always_comb begin
    res     = '0;
    res.lod = LodW'({res_warp, tag_seq_q[res_tag_i]});
  end

  // Intake and cone update rules
  append_free_m :
  assume property (@(posedge clk_i) !append_valid_i || !owned_q[append_tag_i]);
  append_warp_m :
  assume property (@(posedge clk_i) !append_valid_i || 32'(append_warp_i) < NumWarps);
  res_owned_m :
  assume property (@(posedge clk_i) !res_valid_i || (owned_q[res_tag_i] && !finished_q[res_tag_i]));

  // Per-warp order and exactly once
  rsp_warp_a :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid || 32'(rsp.warp) < NumWarps);
  rsp_in_flight_a :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid || appended_q[rsp_warp] != returned_q[rsp_warp]);
  rsp_order_a :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid || rsp.lane == LaneW'(returned_q[rsp_warp]));
  rsp_finished_a :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid || seq_done_q[rsp_warp][returned_q[rsp_warp]]);
  rsp_result_a :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid || rsp.lod == LodW'({rsp_warp, rsp.lane[SeqW-1:0]}));
  // The tag returns one cycle after its pick, which may come in the cycle its
  // result is written.
  logic            res_last_valid_q;
  logic [TagW-1:0] res_last_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_last_valid_q <= 1'b0;
      res_last_tag_q   <= '0;
    end else begin
      res_last_valid_q <= res_valid_i;
      res_last_tag_q   <= res_tag_i;
    end
  end

  free_finished_a :
  assert property (@(posedge clk_i) !rst_ni || !free_valid || (owned_q[free_tag] && finished_q[free_tag]));

  // Every finished hit leaves: the oldest finished hit of a warp waits a bounded time while the
  // texture unit is ready
  for (genvar w = 0; w < NumWarps; w++) begin : gen_warp
    logic oldest_done;
    logic [WaitW-1:0] wait_q;

    assign oldest_done = appended_q[w] != returned_q[w] && seq_done_q[w][returned_q[w]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!oldest_done || !rsp_ready_i || (pop && rsp_warp == WarpIdxW'(w))) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    retire_wait_a :
    assert property (@(posedge clk_i) !rst_ni || 32'(wait_q) <= RetireWaitMax);
  end

  // Reachability
  all_tags_c :
  cover property (@(posedge clk_i) rst_ni && owned_q == '1 && pop);
  result_cycle_free_c :
  cover property (@(posedge clk_i) rst_ni && free_valid && res_last_valid_q && res_last_tag_q == free_tag);

endmodule
