// Dispatch wait bound proof harness
//
// We run the dispatcher with four tags, fewer than the formal configuration has, to keep the
// per-tag keys small enough for the solver. The queue, the hold and the key order see only the
// heads, so the head count is what matters.
module krl_dispatch_formal
  import krl_pkg::*;
  import krl_formal_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgFormal,
    localparam int unsigned NumTags = 4,
`ifdef KRL_FORMAL_HEADS
    localparam int unsigned MaxHeads = `KRL_FORMAL_HEADS,
`else
    localparam int unsigned MaxHeads = (Cfg.num_warps < NumTags) ? Cfg.num_warps : NumTags,
`endif
    localparam int unsigned FillShare = 2,
    localparam int unsigned GiveUpMax = 2,
    localparam int unsigned GiveUpFew = 1,
    localparam int unsigned PaceEvery = 2,
    localparam int unsigned PaceAfter = 0,
    localparam int unsigned KeyW = 5,
    localparam int unsigned SlackSlots = 1,
    localparam int unsigned KeyLead = 2,
    localparam int unsigned TagW = $clog2(NumTags)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               phase_i,
    input logic [NumTags-1:0] ready_i,
    input logic [NumTags-1:0] head_i,
    input logic [NumTags-1:0] fill_i,
    input logic               report_valid_i,
    input logic [   TagW-1:0] report_tag_i,
    input logic               few_tags_i,
    input logic [NumTags-1:0] key_now_i
);

  // Wait bounds in cycles
  // A ready head outside the fill class waits at most one pick per other ready head, and a
  // fill head takes one of those picks after every FillShare of them. A fill head can see each
  // other tag picked ahead of it once, and while the hit port is open every FillShare +
  // GiveUpMax picks hold a fill pick, because the share given up GiveUpMax times closes the
  // port. Once it is closed every pick dispatches a tag that stays out, so NumTags picks are
  // left at most. The fill bound needs the intake to keep the port closed, which the harness
  // assumes below.
  localparam int unsigned HeadWaitMax = 2 * (MaxHeads + (MaxHeads - 1) / FillShare);
  localparam int unsigned FillWaitMax = 2 * (FillShare + GiveUpMax + 1) * NumTags;
  localparam int unsigned CloseMax = 2 * NumTags;
  localparam int unsigned WaitW = $clog2(FillWaitMax + 2);

  logic               disp_valid;
  logic               pace;
  logic               close;
  logic [   TagW-1:0] disp_tag;
  logic [   KeyW-1:0] slot_q;
  logic [   KeyW-1:0] key_q      [NumTags];
  logic [   KeyW-1:0] key_vec    [NumTags];
  logic [NumTags-1:0] keyed_q;

  krl_dispatch #(
      .NumTags   (NumTags),
      .MaxHeads  (MaxHeads),
      .FillShare (FillShare),
      .GiveUpMax (GiveUpMax),
      .GiveUpFew (GiveUpFew),
      .PaceEvery (PaceEvery),
      .PaceAfter (PaceAfter),
      .KeyW      (KeyW),
      .SlackSlots(SlackSlots)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase_i),
      .ready_i       (ready_i),
      .head_i        (head_i),
      .fill_i        (fill_i),
      .slot_i        (slot_q),
      .key_i         (key_vec),
      .report_valid_i(report_valid_i),
      .report_tag_i  (report_tag_i),
      .report_ready_i(ready_i[report_tag_i] && !fill_i[report_tag_i]),
      .few_tags_i    (few_tags_i),
      .disp_valid_o  (disp_valid),
      .disp_tag_o    (disp_tag),
      .pace_o        (pace),
      .close_o       (close)
  );

  // Reset first
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Watched tag, any value held from the start
  // An uninitialized flop that only reloads itself gives the solver a free constant, because
  // read_slang does not read the anyconst attribute or $anyconst.
  logic [TagW-1:0] watch_tag;
  logic watch_disp;
  logic watch_wait;

  always_ff @(posedge clk_i) begin
    watch_tag <= watch_tag;
  end

  assign watch_disp = disp_valid && disp_tag == watch_tag;
  assign watch_wait = ready_i[watch_tag] && head_i[watch_tag] && !watch_disp;

  // Previous cycle
  logic               phase_q;
  logic [NumTags-1:0] ready_q;
  logic [NumTags-1:0] head_q;
  logic [NumTags-1:0] fill_q;
  logic [NumTags-1:0] disp_vec;
  logic [NumTags-1:0] disp_vec_q;

  always_comb begin
    disp_vec = '0;
    disp_vec[disp_tag] = disp_valid;
  end

  always_ff @(posedge clk_i) begin
    phase_q    <= phase_i;
    ready_q    <= ready_i;
    head_q     <= head_i;
    fill_q     <= fill_i;
    disp_vec_q <= disp_vec;
  end

  // Intake and warp list rules for every tag: the phase bit toggles, a ready tag stays ready and
  // a ready head stays a head until it is dispatched, dispatch clears ready, a ready tag keeps
  // its class, and every warp has at most one head. The warp list proof shows that the head
  // hint never has more bits set than there are warps.
  phase_toggle_m :
  assume property (@(posedge clk_i) !started_q || phase_i != phase_q);
  ready_held_m :
  assume property (@(posedge clk_i) !started_q || (ready_q & ~disp_vec_q & ~ready_i) == '0);
  head_held_m :
  assume property (@(posedge clk_i) !started_q || (ready_q & head_q & ~disp_vec_q & ~head_i) == '0);
  fill_held_m :
  assume property (@(posedge clk_i) !started_q || (ready_q & ~disp_vec_q & (fill_q ^ fill_i)) == '0);
  ready_cleared_m :
  assume property (@(posedge clk_i) !started_q || (disp_vec_q & ready_i) == '0);
  head_count_m :
  assume property (@(posedge clk_i) $countones(head_i) <= MaxHeads);

  // The intake names a report head in the cycle after its position report, which is the last
  // condition of its ready rule, so the tag was not ready in the cycle before. With
  // KRL_FORMAL_REPORTS report heads come in any pick cycle, without it there are none.
  report_new_m :
  assume property (@(posedge clk_i) !started_q || !report_valid_i || !ready_q[report_tag_i]);

`ifndef KRL_FORMAL_REPORTS
  no_report_m :
  assume property (@(posedge clk_i) !report_valid_i);
`endif

  // Closed hit port, as the intake keeps it
  // While the dispatcher asks for the port to be closed, no hit is accepted, so a tag that is
  // dispatched does not become ready again until the port opens. Every other tag counts as
  // allocated, because the intake can have all its tags in flight. Tags dispatched while the
  // port is closed are spent.
  logic [NumTags-1:0] spent_q;
  logic [NumTags-1:0] spent;
  logic [31:0] spent_count;

  assign spent = close ? (spent_q | disp_vec) : '0;
  assign spent_count = $countones(spent);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spent_q <= '0;
    end else begin
      spent_q <= spent;
    end
  end

  spent_m :
  assume property (@(posedge clk_i) !close || (spent_q & ready_i) == '0);

  // Keys, as the intake gives them
  // A head takes the slot count as its key in any cycle from the one it becomes a head, when
  // key_now_i says so, and at the latest when it becomes ready, and keeps it until it is
  // dispatched or stops being a head. A head becomes ready within KeyLead slots of its key,
  // as the position report comes a fixed time after acceptance.
  logic [NumTags-1:0] key_new;
  logic [NumTags-1:0] key_aged;

  assign key_new = head_i & ~keyed_q & (key_now_i | ready_i);

  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      logic [KeyW-1:0] age;
      key_vec[t] = keyed_q[t] ? key_q[t] : slot_q;
      age = slot_q - key_vec[t];
      key_aged[t] = keyed_q[t] && 32'(age) >= KeyLead;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '0;
      keyed_q <= '0;
    end else begin
      if (phase_i) begin
        slot_q <= slot_q + KeyW'(1);
      end
      keyed_q <= (keyed_q | key_new) & head_i & ~disp_vec;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      if (key_new[t]) begin
        key_q[t] <= slot_q;
      end
    end
  end

  key_lead_m :
  assume property (@(posedge clk_i) (key_aged & head_i & ~ready_i) == '0);

  // Cycles the watched tag has waited as a ready head
  logic [WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!watch_wait) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Rotating picks of other tags while the watched tag is ready and not a head
  // Such a tag leaves only in a pick with no ready head, and then by the NumTags-th one. Its
  // wait in cycles comes from its warp, which makes it a head once the tags ahead retire.
  logic       any_wait;
  logic       any_pick;
  logic [7:0] any_picks_q;

  assign any_wait = ready_i[watch_tag] && !head_i[watch_tag] && !watch_disp;
  assign any_pick = u_dut.pick_any && !u_dut.pick_fill && u_dut.any_tag != watch_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_picks_q <= '0;
    end else if (!any_wait) begin
      any_picks_q <= '0;
    end else if (any_pick && any_picks_q != '1) begin
      any_picks_q <= any_picks_q + 1'b1;
    end
  end

  // Properties
  disp_ready_a :
  assert property (@(posedge clk_i) !rst_ni || !disp_valid || ready_i[disp_tag]);
  head_wait_a :
  assert property (@(posedge clk_i) !rst_ni || fill_i[watch_tag] || 32'(wait_q) <= HeadWaitMax);
  fill_wait_a :
  assert property (@(posedge clk_i) !rst_ni || 32'(wait_q) <= FillWaitMax);
  any_wait_a :
  assert property (@(posedge clk_i) !rst_ni || 32'(any_picks_q) < NumTags);

  // Cycles the port has been closed
  // Every pick while it is closed dispatches a tag, because a fill head waits. The port closes
  // after a pick, so it has been closed for an even count of cycles in every even cycle.
  logic [WaitW-1:0] close_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_len_q <= '0;
    end else if (!close) begin
      close_len_q <= '0;
    end else if (close_len_q != '1) begin
      close_len_q <= close_len_q + 1'b1;
    end
  end

  close_len_a :
  assert property (@(posedge clk_i) !rst_ni || 32'(close_len_q) <= CloseMax);
  close_phase_a :
  assert property (@(posedge clk_i) !rst_ni || !close || close_len_q[0] == phase_i);
  close_spent_a :
  assert property (@(posedge clk_i) !rst_ni || !close || 32'(close_len_q) + 1 <= 2 * spent_count);

  // Picks the watched fill head can still wait, which lets the induction close early. Every
  // other fill head picked before it lies between the fill pointer and it, and while the port
  // is open each fill pick comes after at most FillShare other picks and GiveUpMax - 1 given
  // up, with NumTags picks kept for a closed port. Once it is closed only the tags not yet
  // spent can be picked.
  logic [TagW-1:0] fill_rank;
  logic [31:0] fill_picks_left;
  logic [TagW-1:0] any_rank;

  assign fill_rank = watch_tag - u_dut.fill_ptr_q;
  assign fill_picks_left = close ? NumTags - spent_count :
      32'(fill_rank) * (FillShare + GiveUpMax) + FillShare - 32'(u_dut.share_q) + GiveUpMax -
      32'(u_dut.given_up_q) + NumTags;
  assign any_rank = watch_tag - u_dut.any_ptr_q;

  fill_rank_a :
  assert property (@(posedge clk_i)
    !rst_ni || !watch_wait || !fill_i[watch_tag] ||
      32'(wait_q) + 2 * fill_picks_left - 32'(phase_i) <= FillWaitMax);
  any_rank_a :
  assert property (@(posedge clk_i)
    !rst_ni || !any_wait || 32'(any_picks_q) + 32'(any_rank) < NumTags);

  // Queue invariants, which help the proof and read the dispatcher's own state
  localparam int unsigned SlotW = (MaxHeads > 1) ? $clog2(MaxHeads) : 1;

  logic [NumTags-1:0] queued;
  logic [NumTags-1:0] pick_vec_q;
  logic [SlotW:0] write_slot;

  logic queue_keys_ok;
  logic [NumTags-1:0] held;

  always_comb begin
    queued = '0;
    queue_keys_ok = 1'b1;
    for (int unsigned i = 0; i < MaxHeads; i++) begin
      logic [SlotW:0] slot;
      slot = (SlotW + 1)'(u_dut.read_slot_q) + (SlotW + 1)'(i);
      if (32'(slot) >= MaxHeads) begin
        slot = slot - (SlotW + 1)'(MaxHeads);
      end
      if (i < 32'(u_dut.count_q)) begin
        queued[u_dut.queue_q[slot[SlotW-1:0]]] = 1'b1;
        if (u_dut.queue_key_q[slot[SlotW-1:0]] != key_q[u_dut.queue_q[slot[SlotW-1:0]]] ||
            !keyed_q[u_dut.queue_q[slot[SlotW-1:0]]]) begin
          queue_keys_ok = 1'b0;
        end
      end
    end
    pick_vec_q = '0;
    pick_vec_q[u_dut.pick_tag_q] = u_dut.pick_valid_q;
    write_slot = (SlotW + 1)'(u_dut.read_slot_q) + (SlotW + 1)'(u_dut.count_q);
    if (32'(write_slot) >= MaxHeads) begin
      write_slot = write_slot - (SlotW + 1)'(MaxHeads);
    end
  end

  share_a :
  assert property (@(posedge clk_i) !rst_ni || 32'(u_dut.share_q) <= FillShare);
  given_up_a :
  assert property (@(posedge clk_i)
    !rst_ni || (32'(u_dut.given_up_q) <= GiveUpMax &&
      (u_dut.given_up_q == '0 || 32'(u_dut.share_q) == FillShare)));
  given_up_close_a :
  assert property (@(posedge clk_i) !rst_ni || close || 32'(u_dut.given_up_q) < GiveUpMax);
  queue_prompt_a :
  assert property (@(posedge clk_i) !rst_ni || !started_q || (queued & fill_q) == '0);
  count_a :
  assert property (@(posedge clk_i) !rst_ni || 32'(u_dut.count_q) <= MaxHeads);
  slot_range_a :
  assert property (@(posedge clk_i)
    !rst_ni || (32'(u_dut.read_slot_q) < MaxHeads && 32'(u_dut.write_slot_q) < MaxHeads));
  write_slot_a :
  assert property (@(posedge clk_i) !rst_ni || (SlotW + 1)'(u_dut.write_slot_q) == write_slot);
  queue_distinct_a :
  assert property (@(posedge clk_i) !rst_ni || $countones(queued) == 32'(u_dut.count_q));
  queue_ready_a :
  assert property (@(posedge clk_i)
    !rst_ni || !started_q || (queued & ~(ready_q & head_q & ~disp_vec_q)) == '0);
  queue_seen_a :
  assert property (@(posedge clk_i) !rst_ni || (queued & ~u_dut.seen_q) == '0);
  seen_ready_a :
  assert property (@(posedge clk_i) !rst_ni || !started_q || (u_dut.seen_q & ~ready_q) == '0);
  seen_accounted_a :
  assert property (@(posedge clk_i)
    !rst_ni || (u_dut.seen_q & ~queued & ~held & ~pick_vec_q & ~disp_vec_q) == '0);
  pick_ready_a :
  assert property (@(posedge clk_i)
    !rst_ni || !u_dut.pick_valid_q ||
      (ready_q[u_dut.pick_tag_q] && !disp_vec_q[u_dut.pick_tag_q] && phase_q &&
       !queued[u_dut.pick_tag_q]));

  // Queued and held heads carry their own keys, which stay recent
  localparam int unsigned AgeMax = KeyLead + HeadWaitMax / 2 + 1;

  logic [NumTags-1:0] prompt_old;
  logic               hold_key_ok;

  always_comb begin
    held = '0;
    held[u_dut.hold_tag_q] = u_dut.hold_valid_q;
    hold_key_ok = u_dut.hold_key_q == key_q[u_dut.hold_tag_q];
    for (int unsigned t = 0; t < NumTags; t++) begin
      logic [KeyW-1:0] age;
      age = slot_q - key_q[t];
      prompt_old[t] = keyed_q[t] && ready_q[t] && head_q[t] && !fill_q[t] && 32'(age) > AgeMax;
    end
  end

  queue_keys_a :
  assert property (@(posedge clk_i) !rst_ni || queue_keys_ok);
  hold_key_a :
  assert property (@(posedge clk_i)
    !rst_ni || !u_dut.hold_valid_q ||
      (keyed_q[u_dut.hold_tag_q] && hold_key_ok));
  hold_queue_a :
  assert property (@(posedge clk_i) !rst_ni || !started_q ||
    (held & ~(ready_q & head_q & ~fill_q & ~disp_vec_q & u_dut.seen_q & ~queued)) == '0);
  key_age_a :
  assert property (@(posedge clk_i) !rst_ni || !started_q || prompt_old == '0);

  // The bounds are reached, except that with more than two heads the head bound is two cycles
  // above the longest wait the cover run finds, that with more than two heads the fill wait is
  // covered six cycles short of its bound to keep the cover depth down, and that with two heads
  // no share is given up, because that takes a third head beside the fill head and the one
  // picked
  localparam int unsigned HeadWaitSeen = (MaxHeads > 2) ? HeadWaitMax - 2 : HeadWaitMax;
  localparam int unsigned FillWaitSeen =
      (MaxHeads > 2) ? FillWaitMax - 6 : 2 * (FillShare + 1) * NumTags;

  head_wait_c :
  cover property (@(posedge clk_i) rst_ni && !fill_i[watch_tag] && 32'(wait_q) == HeadWaitSeen);
  fill_wait_c :
  cover property (@(posedge clk_i) rst_ni && fill_i[watch_tag] && 32'(wait_q) == FillWaitSeen);

  // A fill head takes its share while another head waits
  fill_share_c :
  cover property (@(posedge clk_i)
    rst_ni && u_dut.pick_fill && (!u_dut.queue_empty || u_dut.first_found));

`ifdef KRL_FORMAL_REPORTS
  // A report head goes ahead of a waiting queue, and one leaves the hold
  report_ahead_c :
  cover property (@(posedge clk_i) rst_ni && u_dut.pick_report && !u_dut.queue_empty);
  report_held_c :
  cover property (@(posedge clk_i) rst_ni && u_dut.pick_hold);
`endif

  // More new heads than enter the queue in one cycle, a fill pick given up to heads short of
  // slack, which takes a third head beside the fill head and the one picked, a closed port,
  // and a fill pick while it is closed and the longest closing
  if (MaxHeads > 2) begin : gen_burst_cover
    head_burst_c :
    cover property (@(posedge clk_i) rst_ni && $countones(u_dut.new_heads) > 2);
    fill_given_up_c :
    cover property (@(posedge clk_i) rst_ni && u_dut.fill_given_up);
    pace_c :
    cover property (@(posedge clk_i) rst_ni && pace);
    pace_held_c :
    cover property (@(posedge clk_i)
      rst_ni && u_dut.fill_given_up && u_dut.pace_due && !few_tags_i);
    close_c :
    cover property (@(posedge clk_i) rst_ni && close);
    close_fill_c :
    cover property (@(posedge clk_i) rst_ni && close && u_dut.pick_fill);
    close_len_c :
    cover property (@(posedge clk_i) rst_ni && 32'(close_len_q) == CloseMax);
  end

endmodule
