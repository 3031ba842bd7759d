// Warp list proof harness
module krl_warp_lists_formal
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
    input logic             pick_enable_i
);

  localparam int unsigned WarpIdxW = $clog2(NumWarps);
  // Sequence numbers count appends per warp, and a warp never lists more than NumTags
  localparam int unsigned SeqW = TagW + 1;
  // Cycles the finished oldest tag of a warp waits for its pick while picks are enabled
  localparam int unsigned RetireWaitMax = NumWarps - 1;
  localparam int unsigned WaitW = 4;

  typedef logic [SeqW-1:0] seq_t;

  logic               pick_valid;
  logic [  WarpW-1:0] pick_warp;
  logic [   TagW-1:0] pick_tag;
  logic [NumTags-1:0] head;

  krl_warp_lists #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append_valid_i),
      .append_tag_i  (append_tag_i),
      .append_warp_i (append_warp_i),
      .res_valid_i   (res_valid_i),
      .res_tag_i     (res_tag_i),
      .pick_enable_i (pick_enable_i),
      .pick_valid_o  (pick_valid),
      .pick_warp_o   (pick_warp),
      .pick_tag_o    (pick_tag),
      .head_o        (head)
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
  logic [NumTags-1:0] listed_q;
  logic [NumTags-1:0] finished_q;
  logic [WarpIdxW-1:0] tag_warp_q[NumTags];
  seq_t tag_seq_q[NumTags];
  seq_t appended_q[NumWarps];
  seq_t picked_q[NumWarps];

  logic [WarpIdxW-1:0] append_warp;
  logic [WarpIdxW-1:0] picked_warp;

  assign append_warp = WarpIdxW'(append_warp_i);
  assign picked_warp = WarpIdxW'(pick_warp);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q   <= '0;
      finished_q <= '0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        tag_warp_q[t] <= '0;
        tag_seq_q[t]  <= '0;
      end
      for (int unsigned w = 0; w < NumWarps; w++) begin
        appended_q[w] <= '0;
        picked_q[w]   <= '0;
      end
    end else begin
      if (pick_valid) begin
        listed_q[pick_tag]    <= 1'b0;
        picked_q[picked_warp] <= picked_q[picked_warp] + 1'b1;
      end
      if (res_valid_i) begin
        finished_q[res_tag_i] <= 1'b1;
      end
      if (append_valid_i) begin
        listed_q[append_tag_i]   <= 1'b1;
        finished_q[append_tag_i] <= 1'b0;
        tag_warp_q[append_tag_i] <= append_warp;
        tag_seq_q[append_tag_i]  <= appended_q[append_warp];
        appended_q[append_warp]  <= appended_q[append_warp] + 1'b1;
      end
    end
  end

  // Intake and cone update rules: a tag is appended only once it has been picked, and its
  // result comes once, after the append
  append_free_m :
  assume property (@(posedge clk_i) !append_valid_i || !listed_q[append_tag_i]);
  append_warp_m :
  assume property (@(posedge clk_i) !append_valid_i || 32'(append_warp_i) < NumWarps);
  res_listed_m :
  assume property (@(posedge clk_i)
    !res_valid_i || (listed_q[res_tag_i] && !finished_q[res_tag_i]));

  // Per-warp order and exactly once
  // A head may be picked in the cycle its result arrives, so the result port counts as finished.
  logic pick_finished;

  assign pick_finished = finished_q[pick_tag] || (res_valid_i && res_tag_i == pick_tag);

  pick_listed_a :
  assert property (@(posedge clk_i) !rst_ni || !pick_valid ||
    (listed_q[pick_tag] && pick_finished && tag_warp_q[pick_tag] == picked_warp));
  pick_warp_a :
  assert property (@(posedge clk_i) !rst_ni || !pick_valid || 32'(pick_warp) < NumWarps);
  pick_order_a :
  assert property (@(posedge clk_i) !rst_ni || !pick_valid ||
    tag_seq_q[pick_tag] == picked_q[picked_warp]);
  pick_enabled_a :
  assert property (@(posedge clk_i) !rst_ni || !pick_valid || pick_enable_i);

  // Every finished tag leaves: the oldest tag of a warp, once finished, waits a bounded time
  // while picks are enabled
  for (genvar w = 0; w < NumWarps; w++) begin : gen_warp
    logic oldest_finished;
    logic [WaitW-1:0] wait_q;

    always_comb begin
      oldest_finished = 1'b0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (listed_q[t] && finished_q[t] && tag_warp_q[t] == WarpIdxW'(w) &&
            tag_seq_q[t] == picked_q[w]) begin
          oldest_finished = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!oldest_finished || !pick_enable_i || (pick_valid && picked_warp == WarpIdxW'(w))) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    retire_wait_a :
    assert property (@(posedge clk_i) !rst_ni || 32'(wait_q) <= RetireWaitMax);

    // Each cycle of waiting moves the round-robin pointer at least one warp closer
    int unsigned distance;

    assign distance = (32'(u_dut.rr_ptr_q) <= w) ? w - 32'(u_dut.rr_ptr_q) :
        w + NumWarps - 32'(u_dut.rr_ptr_q);

    retire_pointer_a :
    assert property (@(posedge clk_i) !rst_ni || 32'(wait_q) + distance <= RetireWaitMax);
    retire_wait_c :
    cover property (@(posedge clk_i) rst_ni && 32'(wait_q) == RetireWaitMax);
  end

  // Head hint
  // Every busy warp marks its head, except that in the cycle after a pick the
  // picked warp still marks the retired tag. So no more than NumWarps bits are
  // set, which the dispatch queue's size relies on.
  logic [NumTags-1:0] hint_expected;
  int unsigned head_bits;

  always_comb begin
    hint_expected = '0;
    for (int unsigned w = 0; w < NumWarps; w++) begin
      if (u_dut.refill_valid_q && u_dut.refill_warp_q == WarpIdxW'(w)) begin
        hint_expected[u_dut.refill_old_q] = 1'b1;
      end else if (u_dut.busy_q[w]) begin
        hint_expected[u_dut.head_q[w]] = 1'b1;
      end
    end
  end

  assign head_bits = $countones(head);

  head_hint_a :
  assert property (@(posedge clk_i) !rst_ni || head == hint_expected);
  head_count_a :
  assert property (@(posedge clk_i) !rst_ni || head_bits <= NumWarps);

  // Invariants for the induction
  // They tie the lists' registers, read by hierarchical name, to the shadow, so that the proof
  // closes by k-induction. The prove task uses Bitwuzla, because Yices does not finish this
  // induction step in reasonable time.
  krl_warp_lists_invariants #(
      .Cfg (Cfg),
      .SeqW(SeqW)
  ) u_lists_invariants (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .next_i             (u_dut.next_q),
      .linked_i           (u_dut.linked_q),
      .next_done_i        (u_dut.next_done_q),
      .head_i             (u_dut.head_q),
      .second_i           (u_dut.second_q),
      .tail_i             (u_dut.tail_q),
      .busy_i             (u_dut.busy_q),
      .head_done_i        (u_dut.head_done_q),
      .second_valid_i     (u_dut.second_valid_q),
      .second_done_i      (u_dut.second_done_q),
      .refill_valid_i     (u_dut.refill_valid_q),
      .refill_warp_i      (u_dut.refill_warp_q),
      .refill_old_i       (u_dut.refill_old_q),
      .refill_head_valid_i(u_dut.refill_head_valid_q),
      .refill_head_i      (u_dut.refill_head_q),
      .rr_ptr_i           (u_dut.rr_ptr_q),
      .listed_i           (listed_q),
      .finished_i         (finished_q),
      .tag_warp_i         (tag_warp_q),
      .tag_seq_i          (tag_seq_q),
      .appended_i         (appended_q),
      .picked_i           (picked_q)
  );

  // Reachability
  many_listed_c :
  cover property (@(posedge clk_i) rst_ni && $countones(listed_q) >= 6 && pick_valid);
  heads_full_c :
  cover property (@(posedge clk_i)
    rst_ni && head_bits == NumWarps && u_dut.refill_valid_q && append_valid_i);
  result_cycle_pick_c :
  cover property (@(posedge clk_i) rst_ni && pick_valid && res_valid_i && res_tag_i == pick_tag);

endmodule
