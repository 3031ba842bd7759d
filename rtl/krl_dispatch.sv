// Ready-tag pick for dispatch
//
// On odd cycles we pick one ready tag and register it, and issue it on the
// following even cycle. Every prompt head carries a key, the pick slot in
// which it first had its record, descriptor and head status, and the pick
// takes the earliest key of three candidates: the queue front, the head made
// ready by its position report in the cycle before the pick (report head) and
// a report head held from an earlier pick. Other new heads enter the queue, up
// to two a cycle. Fill heads wait behind them, round-robin, with one pick after
// FillShare prompt picks unless the prompt heads are short of slack. With no
// ready head we take any ready tag from a rotating pointer. While few tags are
// in use, given-up fill shares make the hit port skip an accept slot now and
// then, and GiveUpFew of them in a row close it until no fill head waits, so
// the prompt heads run out and the fill heads leave without cutting into their
// slack. GiveUpMax given-up shares in a row close it whatever the tags do.
module krl_dispatch #(
    parameter int unsigned NumTags = 128,
    parameter int unsigned MaxHeads = NumTags,
    parameter int unsigned FillShare = 4,
    parameter int unsigned GiveUpMax = 2048,
    parameter int unsigned GiveUpFew = 64,
    parameter int unsigned PaceEvery = 32,
    parameter int unsigned PaceAfter = 8,
    parameter int unsigned KeyW = 8,
    parameter int unsigned SlackSlots = 3,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned SlotW = (MaxHeads > 1) ? $clog2(MaxHeads) : 1,
    localparam int unsigned CountW = $clog2(MaxHeads + 1),
    localparam int unsigned ShareW = $clog2(FillShare + 1),
    localparam int unsigned GiveUpW = $clog2(GiveUpMax + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               phase_i,
    input  logic [NumTags-1:0] ready_i,
    input  logic [NumTags-1:0] head_i,
    input  logic [NumTags-1:0] fill_i,
    input  logic [   KeyW-1:0] slot_i,
    input  logic [   KeyW-1:0] key_i         [NumTags],
    input  logic               report_valid_i,
    input  logic [   TagW-1:0] report_tag_i,
    input  logic               report_ready_i,
    input  logic               few_tags_i,
    output logic               disp_valid_o,
    output logic [   TagW-1:0] disp_tag_o,
    output logic               pace_o,
    output logic               close_o
);

  localparam logic [SlotW-1:0] LastSlot = SlotW'(MaxHeads - 1);

  logic [NumTags-1:0] head_ready;
  logic [NumTags-1:0] fill_heads;
  logic               report_head;
  logic [NumTags-1:0] report_vec;
  logic [NumTags-1:0] report_onehot;
  logic [NumTags-1:0] seen_q;
  logic [NumTags-1:0] seen;
  logic [NumTags-1:0] new_seen;
  logic [NumTags-1:0] report_seen;
  logic [NumTags-1:0] disp_vec;
  logic [NumTags-1:0] new_heads;
  logic               first_found;
  logic [   TagW-1:0] first_tag;
  logic               last_found;
  logic [   TagW-1:0] last_tag;
  logic               second_found;

  logic [   TagW-1:0] queue_q              [MaxHeads];
  logic [   KeyW-1:0] queue_key_q          [MaxHeads];
  logic [  SlotW-1:0] read_slot_q;
  logic [  SlotW-1:0] write_slot_q;
  logic [  SlotW-1:0] write_slot_next;
  logic [ CountW-1:0] count_q;
  logic               queue_empty;

  logic               hold_valid_q;
  logic [   TagW-1:0] hold_tag_q;
  logic [   KeyW-1:0] hold_key_q;
  logic [   KeyW-1:0] report_key;
  logic [   KeyW-1:0] first_key;
  logic [   KeyW-1:0] last_key;
  logic [   TagW-1:0] front_tag;
  logic [   KeyW-1:0] front_key;
  logic               report_before_hold;
  logic               front_before_hold;
  logic               front_before_report;
  logic               hold_wins;
  logic               report_wins;
  logic               front_wins;
  logic               prompt_found;
  logic               hold_wins_alone;
  logic               front_wins_alone;
  logic               hold_short;
  logic               report_short;
  logic               front_short;
  logic               hold_short_alone;
  logic               front_short_alone;
  logic [        1:0] rest_count;
  logic               no_slack_with_report;
  logic               no_slack_alone;
  logic               no_slack;
  logic               fill_share;
  logic               fill_idle;
  logic               fill_given_up;
  logic               pace_due;
  logic               close_set;
  logic               report_held;

  logic               pick_phase;
  logic               pick_hold;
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
  logic [   KeyW-1:0] push_first_key;

  logic [   TagW-1:0] any_ptr_q;
  logic               any_found;
  logic [   TagW-1:0] any_tag;
  logic [   TagW-1:0] fill_ptr_q;
  logic               fill_found;
  logic [   TagW-1:0] fill_tag;
  logic [ ShareW-1:0] share_q;
  logic [GiveUpW-1:0] given_up_q;
  logic               pace_q;
  logic               close_q;
  logic               fill_due;
  logic               pick_valid_d;
  logic [   TagW-1:0] pick_tag_d;
  logic               pick_valid_q;
  logic [   TagW-1:0] pick_tag_q;

  // Report head
  // The intake names at most one tag a cycle, and only in the cycle after its
  // position report. Outside a pick cycle the tag is left to the new heads.
  // The intake also tells whether the tag is ready and outside the fill class,
  // because a record that arrives in this cycle would otherwise reach the pick
  // through a 128-way select of the ready vector.
  assign report_head = phase_i && report_valid_i && report_ready_i && head_i[report_tag_i]
      && !seen[report_tag_i];
  assign report_key = key_i[report_tag_i];

  always_comb begin
    report_onehot = '0;
    report_onehot[report_tag_i] = 1'b1;
    disp_vec = '0;
    disp_vec[pick_tag_q] = pick_valid_q;
  end

  assign report_vec = report_head ? report_onehot : '0;

  // New ready heads outside the fill class
  // A tag counts as seen once it is queued or picked, and stays seen while it
  // is ready. A ready tag only stops being ready when it is dispatched. The
  // picked tag is seen from the pick register until its dispatch, which keeps
  // the pick itself off the path to seen_q.
  assign seen       = seen_q | disp_vec;
  assign head_ready = ready_i & head_i;
  assign fill_heads = head_ready & fill_i;
  assign new_heads  = head_ready & ~fill_i & ~seen & ~report_vec;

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

  // Earliest key of the hold, the report head and the queue front
  // Keys wrap, so we compare their difference as a signed number. Ties go to
  // the hold, then to the report head.
  function automatic logic earlier(input logic [KeyW-1:0] a, input logic [KeyW-1:0] b);
    logic [KeyW-1:0] diff;
    diff = a - b;
    return diff[KeyW-1];
  endfunction

  assign queue_empty         = count_q == '0;
  assign front_tag           = queue_q[read_slot_q];
  assign front_key           = queue_key_q[read_slot_q];

  assign report_before_hold  = earlier(report_key, hold_key_q);
  assign front_before_hold   = !queue_empty && earlier(front_key, hold_key_q);
  assign front_before_report = !queue_empty && earlier(front_key, report_key);
  assign hold_wins_alone     = hold_valid_q && !front_before_hold;
  assign front_wins_alone    = !queue_empty && !hold_wins_alone;
  assign hold_wins           = hold_wins_alone && !(report_head && report_before_hold);
  assign report_wins         = report_head && !hold_wins && !front_before_report;
  assign front_wins          = !queue_empty && !hold_wins && !report_wins;
  assign prompt_found        = hold_valid_q || report_head || !queue_empty;

  // A fill pick delays every candidate by a slot, and the winner delays the
  // others by one more each, so the oldest candidate needs a spare slot per
  // candidate. Otherwise the pick stays with the prompt heads. The report head
  // comes late in the cycle, so the slack is found for both of its cases from
  // the registered keys and selected by it at the end.
  function automatic logic short_of_slack(input logic [KeyW-1:0] key, input logic [1:0] candidates);
    logic [KeyW-1:0] age;
    age = slot_i - key;
    return 32'(age) + 32'(candidates) > SlackSlots;
  endfunction

  assign rest_count = 2'(hold_valid_q) + 2'(!queue_empty);
  assign hold_short = short_of_slack(hold_key_q, rest_count + 2'd1);
  assign report_short = short_of_slack(report_key, rest_count + 2'd1);
  assign front_short = short_of_slack(front_key, rest_count + 2'd1);
  assign hold_short_alone = short_of_slack(hold_key_q, rest_count);
  assign front_short_alone = short_of_slack(front_key, rest_count);

  always_comb begin
    no_slack_with_report = report_short;
    if (hold_valid_q && !report_before_hold && !front_before_hold) begin
      no_slack_with_report = hold_short;
    end else if (!queue_empty && front_before_report) begin
      no_slack_with_report = front_short;
    end
    no_slack_alone = front_wins_alone && front_short_alone;
    if (hold_wins_alone) begin
      no_slack_alone = hold_short_alone;
    end
  end

  assign no_slack    = report_head ? no_slack_with_report : no_slack_alone;

  // Pick on odd cycles, issue on even ones
  // A fill pick counts as a rotating pick, so pick_any covers both pointers.
  assign pick_phase  = phase_i;
  assign fill_due    = share_q == ShareW'(FillShare);
  assign fill_share  = fill_due && !no_slack;
  assign fill_idle   = !prompt_found && !first_found;
  assign pick_fill   = pick_phase && fill_found && (fill_share || fill_idle);
  assign pick_rest   = pick_phase && !pick_fill;
  assign pick_hold   = pick_rest && hold_wins;
  assign pick_report = pick_rest && report_wins;
  assign pick_queue  = pick_rest && front_wins;
  assign pick_new    = pick_rest && !prompt_found && first_found;
  assign pick_any    = pick_fill || (pick_rest && fill_idle && any_found);
  assign pop         = pick_queue;

  always_comb begin
    pick_valid_d = pick_queue || pick_new || pick_any;
    pick_tag_d   = pick_fill ? fill_tag : any_tag;
    if (pick_hold) begin
      pick_valid_d = 1'b1;
      pick_tag_d   = hold_tag_q;
    end else if (pick_report) begin
      pick_valid_d = 1'b1;
      pick_tag_d   = report_tag_i;
    end else if (pick_queue) begin
      pick_tag_d = front_tag;
    end else if (pick_new) begin
      pick_tag_d = first_tag;
    end
  end

  // Hold
  // A report head that loses the pick waits in the hold if it is free or
  // freed by this pick. Otherwise it stays unseen and enters the queue in the
  // next cycle with its key.
  assign report_held = report_head && !pick_report && (!hold_valid_q || pick_hold);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_tag_q   <= '0;
      hold_key_q   <= '0;
    end else if (report_held) begin
      hold_valid_q <= 1'b1;
      hold_tag_q   <= report_tag_i;
      hold_key_q   <= report_key;
    end else if (pick_hold) begin
      hold_valid_q <= 1'b0;
    end
  end

  // Queue pushes, the first new head unless picked directly
  assign push_first     = pick_new ? second_found : first_found;
  assign push_second    = !pick_new && second_found;
  assign push_first_tag = pick_new ? last_tag : first_tag;

  assign first_key      = key_i[first_tag];
  assign last_key       = key_i[last_tag];
  assign push_first_key = pick_new ? last_key : first_key;

  // Tags seen from this cycle on
  // The new heads that become seen are the first and the last, whether the
  // first is picked or queued. The report head becomes seen when it is picked
  // or held.
  always_comb begin
    new_seen = '0;
    new_seen[first_tag] = first_found;
    new_seen[last_tag] = last_found;
  end

  assign report_seen = (pick_report || report_held) ? report_onehot : '0;

  assign write_slot_next = (write_slot_q == LastSlot) ? '0 : write_slot_q + SlotW'(1);

  always_ff @(posedge clk_i) begin
    if (push_first) begin
      queue_q[write_slot_q]     <= push_first_tag;
      queue_key_q[write_slot_q] <= push_first_key;
    end
    if (push_second) begin
      queue_q[write_slot_next]     <= last_tag;
      queue_key_q[write_slot_next] <= last_key;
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
      seen_q  <= (seen | new_seen | report_seen) & ready_i;
    end
  end

  // Given-up shares and port pacing
  // At one hit every two clocks nearly every slot is taken, so a share given
  // up could stay given up for as long as the hits keep coming. Once PaceAfter
  // picks have given it up, and after every PaceEvery more, we ask the intake
  // to skip the next accept slot, but only while few_tags_i says few tags are
  // in use. One read latency later the missing record leaves a slot free, the
  // prompt heads catch up and the share can be taken. With many tags in use
  // the reads are long, their gaps in the R channel serve the share, and a
  // skipped slot would only cost the sustained rate.
  //
  // If the R channel stays busy anyway, the GiveUpFew-th given-up pick in a
  // row while few tags are in use, or the GiveUpMax-th in any case, closes the
  // hit port until no fill head is left. Every pick then dispatches a tag
  // that cannot come back while the port is closed, so within NumTags picks
  // the prompt heads run out and every fill head leaves. We never force a fill
  // pick, because that would take a slot a prompt head needs for its latency.
  assign fill_given_up = pick_phase && fill_found && fill_due && !pick_fill;
  assign pace_due = (given_up_q & GiveUpW'(PaceEvery - 1)) == GiveUpW'(PaceAfter);
  assign close_set = fill_given_up && (given_up_q == GiveUpW'(GiveUpMax - 1) ||
      (few_tags_i && given_up_q >= GiveUpW'(GiveUpFew - 1)));

  // Pick register, pointers and fill share
  // The share count only runs while a fill head waits, so a fill head that
  // arrives after a quiet spell never gets ahead of a waiting head at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_tag_q   <= '0;
      any_ptr_q    <= '0;
      fill_ptr_q   <= '0;
      share_q      <= '0;
      given_up_q   <= '0;
      pace_q       <= 1'b0;
      close_q      <= 1'b0;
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
      end else if ((pick_hold || pick_report || pick_queue || pick_new) && !fill_due) begin
        share_q <= share_q + ShareW'(1);
      end
      if (!fill_found || pick_fill) begin
        given_up_q <= '0;
      end else if (fill_given_up && given_up_q != GiveUpW'(GiveUpMax)) begin
        given_up_q <= given_up_q + GiveUpW'(1);
      end
      pace_q <= fill_given_up && pace_due && few_tags_i;
      if (!fill_found) begin
        close_q <= 1'b0;
      end else if (close_set) begin
        close_q <= 1'b1;
      end
    end
  end

  assign disp_valid_o = pick_valid_q;
  assign disp_tag_o   = pick_tag_q;
  assign pace_o       = pace_q;
  assign close_o      = close_q;

  if (GiveUpFew == 0 || GiveUpFew > GiveUpMax || PaceEvery == 0 ||
      (PaceEvery & (PaceEvery - 1)) != 0 || PaceEvery > GiveUpMax + 1 ||
      PaceAfter >= PaceEvery) begin : gen_bad_pace
    $error("krl_dispatch: GiveUpFew, PaceEvery or PaceAfter out of range");
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NumTags-1:0] head_ready_q;
  logic [NumTags-1:0] disp_vec_q;
  logic [NumTags-1:0] queued_q;
  logic [NumTags-1:0] held_vec;
  logic [   KeyW-1:0] prompt_key;
  logic [   KeyW-1:0] prompt_age;
  logic [        1:0] prompt_count;
  logic [NumTags-1:0] push_vec;

  always_comb begin
    push_vec = '0;
    if (push_first) begin
      push_vec[push_first_tag] = 1'b1;
    end
    if (push_second) begin
      push_vec[last_tag] = 1'b1;
    end
    held_vec = '0;
    held_vec[hold_tag_q] = hold_valid_q;
    prompt_key = front_key;
    if (hold_wins) begin
      prompt_key = hold_key_q;
    end else if (report_wins) begin
      prompt_key = report_key;
    end
  end

  // Slack rule as the fill pick needs it, against the selected key
  assign prompt_age   = slot_i - prompt_key;
  assign prompt_count = 2'(hold_valid_q) + 2'(report_head) + 2'(!queue_empty);

  no_slack_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    no_slack == (prompt_found && 32'(prompt_age) + 32'(prompt_count) > SlackSlots));
  report_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    report_valid_i |-> report_ready_i == (ready_i[report_tag_i] && !fill_i[report_tag_i]));

  // Queue contents, and heads that newer heads may have overtaken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ready_q <= '0;
      disp_vec_q   <= '0;
      queued_q     <= '0;
    end else begin
      head_ready_q <= head_ready;
      disp_vec_q   <= disp_vec;
      if (pop) begin
        queued_q[queue_q[read_slot_q]] <= 1'b0;
      end
      if (push_first) begin
        queued_q[push_first_tag] <= 1'b1;
      end
      if (push_second) begin
        queued_q[last_tag] <= 1'b1;
      end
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
    pick_fill && (prompt_found || first_found) |-> fill_due && !no_slack);
  given_up_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(given_up_q) <= GiveUpMax && (given_up_q == '0 || fill_due));
  close_given_up_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    given_up_q == GiveUpW'(GiveUpMax) |-> close_q);
  close_set_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_set && fill_found |=> close_o);
  pace_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_given_up && pace_due && few_tags_i |=> pace_o);
  pace_allowed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pace_o |-> $past(few_tags_i));
  pace_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pace_o |-> !phase_i);
  fill_share_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_phase && fill_found && fill_due && !no_slack |-> pick_fill);
  report_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_phase && report_valid_i && head_ready[report_tag_i] && !fill_i[report_tag_i]
      && !head_ready_q[report_tag_i] |-> pick_report || report_held || hold_valid_q);
  earliest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_hold || pick_report || pick_queue |->
      !(hold_valid_q && earlier(
      hold_key_q, prompt_key
  )) && !(report_head && earlier(
      report_key, prompt_key
  )) && !(!queue_empty && earlier(
      front_key, prompt_key
  )));
  hold_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_valid_q |-> head_ready[hold_tag_q] && !fill_i[hold_tag_q] && !queued_q[hold_tag_q]
      && seen_q[hold_tag_q]);
  key_past_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hold_valid_q && earlier(
      slot_i, hold_key_q
  )) && !(!queue_empty && earlier(
      slot_i, front_key
  )));
  queue_front_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !queue_empty |-> queued_q[queue_q[read_slot_q]]);
  seen_heads_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_phase |-> (head_ready & seen_q & ~queued_q & ~held_vec) == '0);

  // Cycles each tag has waited as a ready head
  // A head left behind in the new-head set can be overtaken by newer heads,
  // so we allow half as many picks again as there are other heads, and one
  // fill pick per FillShare head picks. A fill head can see every other tag
  // picked ahead of it, each after at most FillShare + GiveUpMax - 1 other
  // picks while the port is open, and NumTags picks at most once it is closed.
  // The fill bound holds only with the intake keeping the port closed, as it
  // does. The formal harness proves it, and a tighter one for other heads, at
  // its small sizes.
  localparam int unsigned HeadWaitMax = 3 * MaxHeads + 2;
  localparam int unsigned PromptWaitMax = HeadWaitMax + 2 * (HeadWaitMax / (2 * FillShare) + 1);
  localparam int unsigned FillWaitMax = 2 * (FillShare + GiveUpMax + 1) * NumTags;
  localparam int unsigned HeadWaitW = $clog2(FillWaitMax + 2);

  logic [HeadWaitW-1:0] wait_q[NumTags];

  for (genvar t = 0; t < NumTags; t++) begin : gen_head_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[t] <= '0;
      end else if (!head_ready[t] || disp_vec[t]) begin
        wait_q[t] <= '0;
      end else if (32'(wait_q[t]) <= FillWaitMax) begin
        wait_q[t] <= wait_q[t] + 1'b1;
      end
    end

    head_wait_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fill_i[t] |-> 32'(wait_q[t]) <= PromptWaitMax);
    fill_wait_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q[t]) <= FillWaitMax);
  end
`endif

endmodule
