// Ready-tag pick for dispatch
//
// On odd cycles we pick one ready tag and register it, and issue it on the
// following even cycle. A warp head made ready by its position report in the
// cycle before the pick (report head) goes first, because it has the least
// slack of any hit. Other ready heads go oldest first through a queue that
// takes up to two new heads a cycle, and the heads that a descriptor fill made
// ready (fill heads) wait behind them, round-robin, with one pick after
// FillShare picks of other heads in a row. With no ready head we take any
// ready tag from a rotating pointer.
module krl_dispatch #(
    parameter int unsigned NumTags = 128,
    parameter int unsigned MaxHeads = NumTags,
    parameter int unsigned FillShare = 4,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned SlotW = (MaxHeads > 1) ? $clog2(MaxHeads) : 1,
    localparam int unsigned CountW = $clog2(MaxHeads + 1),
    localparam int unsigned ShareW = $clog2(FillShare + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               phase_i,
    input  logic [NumTags-1:0] ready_i,
    input  logic [NumTags-1:0] head_i,
    input  logic [NumTags-1:0] fill_i,
    input  logic               report_valid_i,
    input  logic [   TagW-1:0] report_tag_i,
    output logic               disp_valid_o,
    output logic [   TagW-1:0] disp_tag_o
);

  localparam logic [SlotW-1:0] LastSlot = SlotW'(MaxHeads - 1);

  logic [NumTags-1:0] head_ready;
  logic [NumTags-1:0] fill_heads;
  logic               report_head;
  logic [NumTags-1:0] report_vec;
  logic [NumTags-1:0] seen_q;
  logic [NumTags-1:0] new_heads;
  logic               first_found;
  logic [   TagW-1:0] first_tag;
  logic               last_found;
  logic [   TagW-1:0] last_tag;
  logic               second_found;

  logic [   TagW-1:0] queue_q         [MaxHeads];
  logic [  SlotW-1:0] read_slot_q;
  logic [  SlotW-1:0] write_slot_q;
  logic [  SlotW-1:0] write_slot_next;
  logic [ CountW-1:0] count_q;
  logic               queue_empty;

  logic               pick_phase;
  logic               pick_report;
  logic               pick_rest;
  logic               pick_queue;
  logic               pick_new;
  logic               pick_any;
  logic               pick_fill;
  logic               pop;
  logic               push_first;
  logic               push_second;
  logic [   TagW-1:0] push_first_tag;
  logic [NumTags-1:0] push_vec;
  logic [NumTags-1:0] pick_vec;

  logic [   TagW-1:0] any_ptr_q;
  logic               any_found;
  logic [   TagW-1:0] any_tag;
  logic [   TagW-1:0] fill_ptr_q;
  logic               fill_found;
  logic [   TagW-1:0] fill_tag;
  logic [ ShareW-1:0] share_q;
  logic               fill_due;
  logic               pick_valid_d;
  logic [   TagW-1:0] pick_tag_d;
  logic               pick_valid_q;
  logic [   TagW-1:0] pick_tag_q;

  // Report head
  // The intake names at most one tag a cycle, and only in the cycle after its
  // position report. Outside a pick cycle the tag is left to the new heads.
  assign report_head = phase_i && report_valid_i && head_i[report_tag_i] && ready_i[report_tag_i]
      && !fill_i[report_tag_i] && !seen_q[report_tag_i];

  always_comb begin
    report_vec = '0;
    report_vec[report_tag_i] = report_head;
  end

  // New ready heads outside the fill class
  // A tag counts as seen once it is queued or picked, and stays seen while it
  // is ready. A ready tag only stops being ready when it is dispatched.
  assign head_ready = ready_i & head_i;
  assign fill_heads = head_ready & fill_i;
  assign new_heads  = head_ready & ~fill_i & ~seen_q & ~report_vec;

  krl_lowest_set #(
      .Width(NumTags)
  ) u_first_new (
      .vec_i  (new_heads),
      .found_o(first_found),
      .index_o(first_tag)
  );

  krl_lowest_set #(
      .Width  (NumTags),
      .Highest(1'b1)
  ) u_last_new (
      .vec_i  (new_heads),
      .found_o(last_found),
      .index_o(last_tag)
  );

  assign second_found = last_found && last_tag != first_tag;

  // Fill heads and any ready tag, each from its own rotating pointer
  krl_rr_pick #(
      .Width(NumTags)
  ) u_fill_pick (
      .req_i  (fill_heads),
      .ptr_i  (fill_ptr_q),
      .found_o(fill_found),
      .index_o(fill_tag)
  );

  krl_rr_pick #(
      .Width(NumTags)
  ) u_any_pick (
      .req_i  (ready_i),
      .ptr_i  (any_ptr_q),
      .found_o(any_found),
      .index_o(any_tag)
  );

  // Pick on odd cycles, issue on even ones
  // A fill pick counts as a rotating pick, so pick_any covers both pointers.
  assign pick_phase  = phase_i;
  assign pick_report = report_head;
  assign pick_rest   = pick_phase && !pick_report;
  assign queue_empty = count_q == '0;
  assign fill_due    = share_q == ShareW'(FillShare);
  assign pick_fill   = pick_rest && fill_found && (fill_due || (queue_empty && !first_found));
  assign pick_queue  = pick_rest && !queue_empty && !pick_fill;
  assign pick_new    = pick_rest && queue_empty && first_found && !pick_fill;
  assign pick_any    = pick_fill || (pick_rest && queue_empty && !first_found && any_found);
  assign pop         = pick_queue;

  always_comb begin
    pick_valid_d = pick_queue || pick_new || pick_any;
    pick_tag_d   = pick_fill ? fill_tag : any_tag;
    if (pick_report) begin
      pick_valid_d = 1'b1;
      pick_tag_d   = report_tag_i;
    end else if (pick_queue) begin
      pick_tag_d = queue_q[read_slot_q];
    end else if (pick_new) begin
      pick_tag_d = first_tag;
    end
  end

  // Queue pushes, the first new head unless picked directly
  assign push_first     = pick_new ? second_found : first_found;
  assign push_second    = !pick_new && second_found;
  assign push_first_tag = pick_new ? last_tag : first_tag;

  always_comb begin
    push_vec = '0;
    pick_vec = '0;
    if (push_first) begin
      push_vec[push_first_tag] = 1'b1;
    end
    if (push_second) begin
      push_vec[last_tag] = 1'b1;
    end
    pick_vec[pick_tag_d] = pick_valid_d;
  end

  assign write_slot_next = (write_slot_q == LastSlot) ? '0 : write_slot_q + SlotW'(1);

  always_ff @(posedge clk_i) begin
    if (push_first) begin
      queue_q[write_slot_q] <= push_first_tag;
    end
    if (push_second) begin
      queue_q[write_slot_next] <= last_tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q  <= '0;
      write_slot_q <= '0;
      count_q      <= '0;
      seen_q       <= '0;
    end else begin
      if (pop) begin
        read_slot_q <= (read_slot_q == LastSlot) ? '0 : read_slot_q + SlotW'(1);
      end
      if (push_second) begin
        write_slot_q <= (write_slot_next == LastSlot) ? '0 : write_slot_next + SlotW'(1);
      end else if (push_first) begin
        write_slot_q <= write_slot_next;
      end
      count_q <= count_q + CountW'(push_first) + CountW'(push_second) - CountW'(pop);
      seen_q  <= (seen_q | push_vec | pick_vec) & ready_i;
    end
  end

  // Pick register, pointers and fill share
  // The share count only runs while a fill head waits, so a fill head that
  // arrives after a quiet spell never gets ahead of a waiting head at once. A
  // report pick leaves the count alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_tag_q   <= '0;
      any_ptr_q    <= '0;
      fill_ptr_q   <= '0;
      share_q      <= '0;
    end else begin
      pick_valid_q <= pick_valid_d;
      if (pick_valid_d) begin
        pick_tag_q <= pick_tag_d;
      end
      if (pick_fill) begin
        fill_ptr_q <= fill_tag + TagW'(1);
      end else if (pick_any) begin
        any_ptr_q <= any_tag + TagW'(1);
      end
      if (!fill_found || pick_fill) begin
        share_q <= '0;
      end else if (pick_queue || pick_new) begin
        share_q <= share_q + ShareW'(1);
      end
    end
  end

  assign disp_valid_o = pick_valid_q;
  assign disp_tag_o   = pick_tag_q;

  // Assertions
`ifndef SYNTHESIS
  logic [NumTags-1:0] head_ready_q;
  logic [NumTags-1:0] disp_vec;
  logic [NumTags-1:0] disp_vec_q;
  logic [NumTags-1:0] queued_q;
  logic [NumTags-1:0] passed_q;
  logic [NumTags-1:0] older_heads;
  logic               report_pick_q;

  always_comb begin
    disp_vec = '0;
    disp_vec[disp_tag_o] = disp_valid_o;
  end

  // Queue contents, and heads that newer heads may have overtaken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ready_q  <= '0;
      disp_vec_q    <= '0;
      queued_q      <= '0;
      passed_q      <= '0;
      report_pick_q <= 1'b0;
    end else begin
      head_ready_q  <= head_ready;
      disp_vec_q    <= disp_vec;
      report_pick_q <= pick_report;
      if (pop) begin
        queued_q[queue_q[read_slot_q]] <= 1'b0;
      end
      if (push_first) begin
        queued_q[push_first_tag] <= 1'b1;
      end
      if (push_second) begin
        queued_q[last_tag] <= 1'b1;
      end
      passed_q <= (passed_q | (new_heads & ~push_vec & ~pick_vec)) & head_ready;
    end
  end

  disp_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid_o |-> !phase_i);
  disp_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid_o |=> !disp_valid_o);
  pick_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_d |-> ready_i[pick_tag_d]);
  head_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_phase && |head_ready |-> pick_valid_d && head_i[pick_tag_d]);
  head_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (head_ready_q & ~head_ready & ~disp_vec_q) == '0);
  queue_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) + 32'(push_first) + 32'(push_second) <= MaxHeads + 32'(pop));
  queue_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) == $countones(queued_q));
  queue_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (push_vec & queued_q) == '0);
  queue_heads_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (queued_q & ~head_ready) == '0);
  queue_no_fill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (queued_q & fill_i) == '0);
  fill_behind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_fill && (!queue_empty || first_found) |-> fill_due);
  fill_share_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_rest && fill_found && fill_due |-> pick_fill);
  report_pick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_phase && report_valid_i && head_ready[report_tag_i] && !fill_i[report_tag_i]
      && !head_ready_q[report_tag_i] |-> pick_valid_d && pick_tag_d == report_tag_i);
  queue_front_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !queue_empty |-> queued_q[queue_q[read_slot_q]]);
  seen_heads_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_phase |-> (head_ready & seen_q & ~queued_q) == '0);

  // Cycles each tag has waited as a ready head
  // A head left behind in the new-head set can be overtaken by newer heads,
  // so we allow half as many picks again as there are other heads, and one
  // fill pick per FillShare head picks. A fill head can see every other tag
  // picked ahead of it, each after at most FillShare other picks. The formal
  // harness proves the fill bound, and a tighter one for other heads, at its
  // small sizes. The two cycles of a report pick are not counted, because a
  // steady stream of report heads holds every other tag for as long as it
  // lasts.
  localparam int unsigned HeadWaitMax = 3 * MaxHeads + 2;
  localparam int unsigned PromptWaitMax = HeadWaitMax + 2 * (HeadWaitMax / (2 * FillShare) + 1);
  localparam int unsigned FillWaitMax = 2 * (FillShare + 1) * NumTags;
  localparam int unsigned HeadWaitW = $clog2(FillWaitMax + 2);

  logic [HeadWaitW-1:0] wait_q[NumTags];

  for (genvar t = 0; t < NumTags; t++) begin : gen_head_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[t] <= '0;
      end else if (!head_ready[t] || disp_vec[t]) begin
        wait_q[t] <= '0;
      end else if (!pick_report && !report_pick_q && 32'(wait_q[t]) <= FillWaitMax) begin
        wait_q[t] <= wait_q[t] + 1'b1;
      end
    end

    head_wait_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fill_i[t] |-> 32'(wait_q[t]) <= PromptWaitMax);
    fill_wait_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q[t]) <= FillWaitMax);
  end

  // Oldest first, except for heads overtaken in the new-head set
  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      older_heads[t] = head_ready[t] && !fill_i[t] && !passed_q[t] && wait_q[t] > wait_q[pick_tag_d];
    end
  end

  head_oldest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pick_queue || pick_new) |-> older_heads == '0);
`endif

endmodule
