// Hit rate under fills that release many warp heads at once

// The rate runs from this many cycles after the first offer to the accept of the hit this many
// places before the last, while the offered queue is still full.
localparam int unsigned FillRateSkip = 1000;
localparam int unsigned FillRateTail = 64;
localparam real FillRateTarget = 0.499;
localparam int unsigned FillRateHotTextures = 16;
localparam logic [TexIdW-1:0] FillRateNewTex = 16'd256;

// Even cycles of a window refused for this cause
function automatic int unsigned slots_of_kind(slot_kind_e kind, longint unsigned from_cycle,
                                              longint unsigned to_cycle);
  int unsigned count = 0;
  foreach (slot_log[i])
  if (slot_log[i].cycle >= from_cycle && slot_log[i].cycle < to_cycle && slot_log[i].kind == kind)
    count++;
  return count;
endfunction

task automatic test_throughput_fills();
  int unsigned block = knobs.number("fill_block", 340);
  int unsigned shared = knobs.number("fill_share", 31);
  int unsigned blocks, from_index, to_index, shared_hits = 0, desc_reads_before;
  int unsigned measured = 0, late = 0, over = 0, unanswered = 0, held_low;
  longint unsigned origin, from_cycle, to_cycle;
  longint unsigned worst_wait = 0, worst_shared = 0, worst_shared_read = 0, late_worst = 0;
  krl_hit_item stream[$], last_of_warp[int unsigned];
  bit  queries;
  real rate;

  knobs.hits = 12000;
  latency_record = 1;
  start();
  blocks = (knobs.hits + block - 1) / block;
  for (int unsigned tex = 0; tex < FillRateHotTextures; tex++) square_desc(TexIdW'(tex));
  for (int unsigned k = 0; k < blocks; k++) square_desc(FillRateNewTex + TexIdW'(k));
  queries = Cfg.en_gate;
  if (queries) program_random_groups(0, 64);

  // Warm-up fills
  for (int unsigned tex = 0; tex < FillRateHotTextures; tex++) begin
    krl_hit_item item = texture_hit(TexIdW'(tex), 0);
    item.req.warp = WarpW'(tex);
    send_queue.push_back(item);
  end
  drain();
  desc_reads_before = desc_mem.reads;

  // The first hits of every block come from different warps in a row and share one new texture.
  for (int unsigned i = 0; i < knobs.hits; i++) begin
    bit is_shared = i % block < shared;
    logic [TexIdW-1:0] tex_id = is_shared ? FillRateNewTex + TexIdW'(i / block) :
        TexIdW'($urandom_range(
        FillRateHotTextures - 1
    ));
    krl_hit_item item = texture_hit(tex_id, 0);
    item.req.warp = WarpW'(i % 32);
    item.req.lane = LaneW'(i / 32 % 32);
    stream.push_back(item);
    if (is_shared) shared_hits++;
  end

  slot_monitor_on = 1;
  if (queries) repeat (2 * knobs.hits + FillRateSkip) send_query(random_query($urandom_range(63)));
  origin = cycle;
  foreach (stream[i]) send_queue.push_back(stream[i]);
  drain();
  slot_monitor_on = 0;
  if (queries) begin
    wait_queries();
    report_queries();
  end

  // Rate over the window
  from_cycle = origin + 64'(FillRateSkip);
  to_index   = knobs.hits - FillRateTail;
  to_cycle   = stream[to_index].accept_cycle;
  from_index = 0;
  while (from_index < to_index && stream[from_index].accept_cycle < from_cycle) from_index++;
  rate = real'(to_index - from_index) / real'(to_cycle - from_cycle);
  report_slots(from_cycle, to_cycle);
  held_low = slots_of_kind(SlotOther, from_cycle, to_cycle);

  // Wait bound of every hit, counted from acceptance, and the latency limit where it applies
  foreach (stream[i]) begin
    hit_latency_t latency;
    string exclusion;
    int unsigned warp = 32'(stream[i].req.warp);
    bit older_waiting = last_of_warp.exists(warp);
    longint unsigned waited;
    if (!stream[i].returned) begin
      unanswered++;
      continue;
    end
    waited = stream[i].response_cycle - stream[i].accept_cycle;
    if (waited > worst_wait) worst_wait = waited;
    if (waited > FillWaitLimit) over++;
    if (i % block < shared) begin
      if (waited > worst_shared) worst_shared = waited;
      if (attr_reads.exists(
              stream[i].req.rec_addr
          ) && stream[i].response_cycle - attr_reads[stream[i].req.rec_addr].rlast_cycle >
              worst_shared_read)
        worst_shared_read =
            stream[i].response_cycle - attr_reads[stream[i].req.rec_addr].rlast_cycle;
    end

    if (older_waiting) older_waiting = last_of_warp[warp].response_cycle > stream[i].accept_cycle;
    last_of_warp[warp] = stream[i];
    latency = classify_hit(stream[i]);
    exclusion = latency_exclusion(stream[i], latency, 32'(older_waiting));
    if (exclusion != "") begin
      note_exclusion(exclusion);
      continue;
    end
    measured++;
    if (latency.extra > 40) begin
      late++;
      if (latency.extra > late_worst) late_worst = latency.extra;
    end
  end
  report_exclusions("throughput_fills");

  $display("FIGURES throughput_fills: blocks of %0d hits with %0d sharing a new texture, %0d hits",
           block, shared, knobs.hits);
  $display("  %.4f hits per clock over hits %0d to %0d (cycles %0d to %0d), queries %0d", rate,
           from_index, to_index, from_cycle - origin, to_cycle - origin, queries);
  $display("  %0d of %0d hits on a new texture, %0d descriptor reads after the warm-up",
           shared_hits, knobs.hits, desc_mem.reads - desc_reads_before);
  $display("  worst wait %0d cycles from acceptance, %0d for the hits that a fill released %s",
           worst_wait, worst_shared, $sformatf("(%0d from their RLAST)", worst_shared_read));
  $display("  %0d of %0d hits under the latency limit over it, worst %0d beyond the read", late,
           measured, late_worst);

  if (rate < FillRateTarget)
    tb_error($sformatf(
             "throughput_fills: %.4f hits per clock with blocks of %0d sharing %0d, below %.3f",
             rate,
             block,
             shared,
             FillRateTarget
             ));
  if (held_low != 0)
    tb_error(
        $sformatf(
        "throughput_fills: %0d accept slots refused with a tag free and the lookup ready", held_low
        ));
  if (real'(shared_hits) > 0.1 * real'(knobs.hits))
    tb_error("throughput_fills: more than 10% of lookups on a texture not cached");
  if (unanswered != 0 || over != 0)
    tb_error($sformatf(
             "throughput_fills: %0d hits unanswered and %0d over %0d cycles from acceptance",
             unanswered,
             over,
             FillWaitLimit
             ));
  if (late != 0)
    tb_error($sformatf(
             "throughput_fills: %0d of %0d hits under the latency limit over it, worst %0d",
             late,
             measured,
             late_worst
             ));
  if (measured == 0) tb_error("throughput_fills: no hit met the latency limit's conditions");
endtask
