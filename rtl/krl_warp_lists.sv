// Per-warp tag lists and the retire pick
//
// A list serves the warps that share the low log2(num_warps) warp bits. It
// keeps its two oldest tags (head and second) in flops with their done flags,
// and the rest hangs off a per-tag next pointer. Each clock we pick, round-robin,
// one list whose head is done or gets its result in this cycle, and move its
// second up to head. The new second is looked up from the next pointers a cycle
// later, and a pick of the same list then takes the looked-up tag directly, so
// one list can retire every clock.
module krl_warp_lists
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned TagW = tag_w(Cfg)
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Append at the tail
    input logic             append_valid_i,
    input logic [ TagW-1:0] append_tag_i,
    // A build with fewer warps selects the list by the low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [WarpW-1:0] append_warp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Result written
    input logic            res_valid_i,
    input logic [TagW-1:0] res_tag_i,

    // Retire pick
    input  logic             pick_enable_i,
    output logic             pick_valid_o,
    output logic [WarpW-1:0] pick_warp_o,
    output logic [ TagW-1:0] pick_tag_o,

    output logic [NumTags-1:0] head_o
);

  localparam int unsigned NumWarps = Cfg.num_warps;
  localparam int unsigned WarpIdxW = warp_idx_w(Cfg);
  localparam logic [WarpIdxW-1:0] LastWarp = WarpIdxW'(NumWarps - 1);

  typedef logic [TagW-1:0] tag_t;

  // Per-tag links
  tag_t                next_q              [ NumTags];
  logic [ NumTags-1:0] linked_q;
  logic [ NumTags-1:0] next_done_q;
  logic [ NumTags-1:0] next_done;
  logic [ NumTags-1:0] is_head_q;

  // Per-warp window
  tag_t                head_q              [NumWarps];
  tag_t                second_q            [NumWarps];
  tag_t                tail_q              [NumWarps];
  logic [NumWarps-1:0] busy_q;
  logic [NumWarps-1:0] head_done_q;
  logic [NumWarps-1:0] second_valid_q;
  logic [NumWarps-1:0] second_done_q;

  tag_t                head_d              [NumWarps];
  tag_t                second_d            [NumWarps];
  logic [NumWarps-1:0] busy_d;
  logic [NumWarps-1:0] head_done_d;
  logic [NumWarps-1:0] second_valid_d;
  logic [NumWarps-1:0] second_done_d;

  // Refill stage, one cycle after a pick
  logic                refill_valid_q;
  logic [WarpIdxW-1:0] refill_warp_q;
  tag_t                refill_old_q;
  logic                refill_head_valid_q;
  tag_t                refill_head_q;
  tag_t                refill_second;
  logic                refill_second_valid;
  logic                refill_second_done;

  // Effective second of each warp, after the refill
  tag_t                second              [NumWarps];
  logic [NumWarps-1:0] second_valid;
  logic [NumWarps-1:0] second_done;
  tag_t                after_head          [NumWarps];
  logic [NumWarps-1:0] after_busy;

  logic [NumWarps-1:0] append_hit;
  logic [NumWarps-1:0] res_hit_head;
  logic [NumWarps-1:0] res_hit_second;
  logic [NumWarps-1:0] eligible;
  logic [NumWarps-1:0] grant;
  logic                pick_found;
  logic [WarpIdxW-1:0] pick_index;
  logic [WarpIdxW-1:0] rr_ptr_q;
  tag_t                append_tail;
  logic                append_busy;

  // Each tag tracks whether its successor is done, so the refill needs one
  // lookup by the new head instead of two chained ones.
  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      next_done[t] = next_done_q[t] || (res_valid_i && res_tag_i == next_q[t]);
    end
  end

  // Refill lookup
  assign refill_second = next_q[refill_head_q];
  assign refill_second_valid = refill_valid_q && refill_head_valid_q && linked_q[refill_head_q];
  assign refill_second_done = next_done[refill_head_q];

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      logic pending;
      pending = refill_valid_q && refill_warp_q == WarpIdxW'(w);
      append_hit[w] = append_valid_i && append_warp_i[WarpIdxW-1:0] == WarpIdxW'(w);
      res_hit_head[w] = res_valid_i && busy_q[w] && res_tag_i == head_q[w];
      res_hit_second[w] = res_valid_i && second_valid_q[w] && res_tag_i == second_q[w];
      if (pending) begin
        second[w]       = refill_second;
        second_valid[w] = refill_second_valid;
        second_done[w]  = refill_second_done;
      end else begin
        second[w] = second_q[w];
        second_valid[w] = second_valid_q[w];
        second_done[w] = second_done_q[w] || res_hit_second[w];
      end
      after_head[w] = second_valid[w] ? second[w] : append_tag_i;
      after_busy[w] = second_valid[w] || append_hit[w];
      eligible[w]   = busy_q[w] && (head_done_q[w] || res_hit_head[w]) && pick_enable_i;
    end
  end

  // Round-robin pick
  krl_rr_pick #(
      .Width(NumWarps)
  ) u_pick (
      .req_i  (eligible),
      .ptr_i  (rr_ptr_q),
      .found_o(pick_found),
      .index_o(pick_index)
  );

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      grant[w] = pick_found && pick_index == WarpIdxW'(w);
    end
  end

  assign pick_valid_o = pick_found;
  assign pick_warp_o  = WarpW'(pick_index);
  assign pick_tag_o   = head_q[pick_index];

  // Per-warp next state
  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      head_d[w]         = head_q[w];
      busy_d[w]         = busy_q[w];
      head_done_d[w]    = head_done_q[w] || res_hit_head[w];
      second_d[w]       = second[w];
      second_valid_d[w] = second_valid[w];
      second_done_d[w]  = second_done[w];

      if (grant[w]) begin
        // The new second is refilled from the links next cycle.
        head_d[w]         = after_head[w];
        busy_d[w]         = after_busy[w];
        head_done_d[w]    = second_valid[w] && second_done[w];
        second_valid_d[w] = 1'b0;
        second_done_d[w]  = 1'b0;
      end else if (!busy_q[w]) begin
        if (append_hit[w]) begin
          head_d[w]      = append_tag_i;
          busy_d[w]      = 1'b1;
          head_done_d[w] = 1'b0;
        end
      end else if (!second_valid[w] && append_hit[w]) begin
        second_d[w]       = append_tag_i;
        second_valid_d[w] = 1'b1;
        second_done_d[w]  = 1'b0;
      end
    end
  end

  // Tail of the appending warp
  assign append_tail = tail_q[append_warp_i[WarpIdxW-1:0]];
  assign append_busy = busy_q[append_warp_i[WarpIdxW-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        head_q[w]   <= '0;
        second_q[w] <= '0;
        tail_q[w]   <= '0;
      end
      busy_q         <= '0;
      head_done_q    <= '0;
      second_valid_q <= '0;
      second_done_q  <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        head_q[w]   <= head_d[w];
        second_q[w] <= second_d[w];
        if (append_hit[w]) begin
          tail_q[w] <= append_tag_i;
        end
      end
      busy_q         <= busy_d;
      head_done_q    <= head_done_d;
      second_valid_q <= second_valid_d;
      second_done_q  <= second_done_d;
    end
  end

  // Per-tag links
  // A link from a tail that retires in the same cycle is written anyway. The
  // retired tag is never read as a list member again, and its next append
  // clears the link.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        next_q[t] <= '0;
      end
      linked_q    <= '0;
      next_done_q <= '0;
    end else begin
      next_done_q <= next_done;
      if (append_valid_i && append_busy) begin
        next_q[append_tail]      <= append_tag_i;
        linked_q[append_tail]    <= 1'b1;
        next_done_q[append_tail] <= 1'b0;
      end
      if (append_valid_i) begin
        linked_q[append_tag_i] <= 1'b0;
      end
    end
  end

  // Refill stage and round-robin pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_valid_q      <= 1'b0;
      refill_warp_q       <= '0;
      refill_old_q        <= '0;
      refill_head_valid_q <= 1'b0;
      refill_head_q       <= '0;
      rr_ptr_q            <= '0;
    end else begin
      refill_valid_q <= pick_found;
      if (pick_found) begin
        refill_warp_q       <= pick_index;
        refill_old_q        <= pick_tag_o;
        refill_head_valid_q <= after_busy[pick_index];
        refill_head_q       <= after_head[pick_index];
        rr_ptr_q            <= pick_index == LastWarp ? '0 : pick_index + 1'b1;
      end
    end
  end

  // Head hint, a cycle behind a retire
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_head_q <= '0;
    end else begin
      if (refill_valid_q) begin
        is_head_q[refill_old_q] <= 1'b0;
      end
      if (refill_valid_q && refill_head_valid_q) begin
        is_head_q[refill_head_q] <= 1'b1;
      end
      if (append_valid_i && !append_busy) begin
        is_head_q[append_tag_i] <= 1'b1;
      end
    end
  end

  assign head_o = is_head_q;

  // Assertions
`ifndef SYNTHESIS
  logic [NumTags-1:0] listed_q;
  logic [NumTags-1:0] done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      done_q   <= '0;
    end else begin
      if (pick_found) begin
        listed_q[pick_tag_o] <= 1'b0;
      end
      if (res_valid_i) begin
        done_q[res_tag_i] <= 1'b1;
      end
      if (append_valid_i) begin
        listed_q[append_tag_i] <= 1'b1;
        done_q[append_tag_i]   <= 1'b0;
      end
    end
  end

  append_free_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    append_valid_i |-> !listed_q[append_tag_i]);
  res_listed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_valid_i |-> listed_q[res_tag_i] && !done_q[res_tag_i]);
  pick_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_found |-> listed_q[pick_tag_o] &&
      (done_q[pick_tag_o] || (res_valid_i && res_tag_i == pick_tag_o)));
  grant_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  // One list per append
  logic [NumWarps-1:0] append_expected;

  assign append_expected = append_valid_i ? NumWarps'(1) << append_warp_i[WarpIdxW-1:0] : '0;

  append_one_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) append_hit == append_expected);
  append_onto_tail_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    append_valid_i && append_busy |-> listed_q[append_tail] && !linked_q[append_tail]);
  append_busy_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    append_valid_i |-> append_busy == |(append_hit & busy_q));

  for (genvar w = 0; w < NumWarps; w++) begin : gen_warp_checks
    logic pending;
    assign pending = refill_valid_q && refill_warp_q == WarpIdxW'(w);

    idle_warp_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_q[w] |-> !head_done_q[w] && !second_valid_q[w]);
    head_listed_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q[w] |-> listed_q[head_q[w]] && listed_q[tail_q[w]]);
    head_done_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q[w] |-> head_done_q[w] == done_q[head_q[w]]);
    second_matches_tail_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q[w] && !pending |-> second_valid_q[w] == (head_q[w] != tail_q[w]));
    second_linked_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      second_valid_q[w] && !pending |->
        linked_q[head_q[w]] && next_q[head_q[w]] == second_q[w] &&
        second_done_q[w] == done_q[second_q[w]]);
    next_done_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q[w] && linked_q[head_q[w]] |-> next_done_q[head_q[w]] == done_q[next_q[head_q[w]]]);
    tail_unlinked_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q[w] |-> !linked_q[tail_q[w]]);

    // Round-robin bound: other warps are picked at most NumWarps - 1 times in a row over it
    logic [WarpIdxW:0] passed_over_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_over_q <= '0;
      end else if (!eligible[w] || grant[w]) begin
        passed_over_q <= '0;
      end else if (pick_found) begin
        passed_over_q <= passed_over_q + 1'b1;
      end
    end

    fair_pick_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(passed_over_q) < NumWarps);
  end

  // Per-warp order: each pick takes the oldest append of its warp not yet picked. The counts
  // wrap, which is safe because a warp never has more than NumTags tags listed.
  localparam int unsigned OrderW = TagW + 1;

  logic [OrderW-1:0] appended_q[NumWarps];
  logic [OrderW-1:0] picked_q[NumWarps];
  logic [OrderW-1:0] order_q[NumTags];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        appended_q[w] <= '0;
        picked_q[w]   <= '0;
      end
      for (int unsigned t = 0; t < NumTags; t++) begin
        order_q[t] <= '0;
      end
    end else begin
      if (pick_found) begin
        picked_q[pick_index] <= picked_q[pick_index] + 1'b1;
      end
      if (append_valid_i) begin
        appended_q[append_warp_i[WarpIdxW-1:0]] <= appended_q[append_warp_i[WarpIdxW-1:0]] + 1'b1;
        order_q[append_tag_i] <= appended_q[append_warp_i[WarpIdxW-1:0]];
      end
    end
  end

  pick_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_found |-> order_q[pick_tag_o] == picked_q[pick_index]);

  // Head hint, at most one bit per warp
  // In the cycle after a pick the hint still marks the retired tag, not the
  // warp's new head. The dispatch queue holds one entry per warp and relies
  // on this bound.
  logic [NumTags-1:0] hint_expected;

  always_comb begin
    hint_expected = '0;
    for (int unsigned w = 0; w < NumWarps; w++) begin
      if (refill_valid_q && refill_warp_q == WarpIdxW'(w)) begin
        hint_expected[refill_old_q] = 1'b1;
      end else if (busy_q[w]) begin
        hint_expected[head_q[w]] = 1'b1;
      end
    end
  end

  head_hint_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_head_q == hint_expected);
  head_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(head_o) <= NumWarps);
`endif

endmodule
