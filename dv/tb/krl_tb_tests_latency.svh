// Latency tests with short attribute reads

// One hit at a time on a cached texture, each read answered at a fixed latency. A record is a
// two-beat burst and its first beat can only be taken in the cycle after the AR handshake, so
// two cycles from AR to RLAST is the shortest read there is.
task automatic test_latency_short();
  int unsigned latencies[12] = '{2, 3, 4, 5, 6, 7, 8, 16, 24, 28, 32, 64};
  localparam int unsigned Repeats = 4;
  logic [TexIdW-1:0] tex_id = scene.ColdTexBase + 16'h6000;
  string over = "", figures = "";
  int unsigned warp = 0;
  knobs.hits = 0;
  latency_record = 1;
  start();

  // Descriptor filled first
  send_queue.push_back(texture_hit(tex_id, 0));
  drain();
  scoreboard.keep_returned = 1;

  foreach (latencies[i]) begin
    longint unsigned worst = 0;
    attr_mem.fixed_latency = latencies[i];
    for (int repeat_index = 0; repeat_index < Repeats; repeat_index++) begin
      krl_hit_item  item = texture_hit(tex_id, 0);
      hit_latency_t result;
      item.req.warp = WarpW'(warp);
      warp = (warp + 1) % 32;
      send_queue.push_back(item);
      drain();
      if (!bound_hit("latency_short", item, result)) continue;
      if (result.ar_to_rlast != 64'(latencies[i]))
        tb_error($sformatf(
                 "latency_short: read answered in %0d cycles, expected %0d",
                 result.ar_to_rlast,
                 latencies[i]
                 ));
      if (result.extra > worst) worst = result.extra;
      $display("latency_short: AR to RLAST %0d, read latency %0d, response %0d after accept,",
               result.ar_to_rlast, result.read_latency, item.response_cycle - item.accept_cycle);
      $display("  %0d beyond the read, %0d after RLAST", result.extra,
               item.response_cycle - attr_reads[item.req.rec_addr].rlast_cycle);
    end
    figures = {figures, $sformatf(" L%0d %0d", latencies[i], worst)};
    if (worst > 40) over = {over, $sformatf(" L%0d %0d", latencies[i], worst)};
    scoreboard.returned.delete();
  end
  attr_mem.fixed_latency = 0;
  $display("FIGURES latency_short: worst cycles beyond the read at each read latency:%s", figures);
  if (over != "") tb_error($sformatf("latency_short: over 40 cycles beyond the read at%s", over));
endtask

// A short read that ends just before the long reads of two older heads, whose beats interleave
// (first beat of one, first of the other, then the two RLASTs). The older reads are held by the
// memory until the short read completes and then follow it by 1 to 40 cycles, so that at some
// offset they become ready in the same cycle as the short-read hit, whatever its position
// phase takes. All three hits meet the bound's conditions.
task automatic test_latency_contend();
  int unsigned latencies[2] = '{2, 3};
  localparam int unsigned LastOffset = 40;
  localparam int unsigned NumHits = 3;
  localparam int unsigned OlderLead = 60;
  logic [TexIdW-1:0] tex_id = scene.ColdTexBase + 16'h6800;
  string over = "", figures = "";
  int unsigned rounds = 0, measured = 0, older_over = 0;
  longint unsigned older_worst = 0;
  knobs.hits = 0;
  latency_record = 1;
  start();

  send_queue.push_back(texture_hit(tex_id, 0));
  drain();
  scoreboard.keep_returned = 1;

  foreach (latencies[i]) begin
    longint unsigned worst = 0;
    int unsigned worst_offset = 0;
    attr_mem.fixed_latency = latencies[i];
    for (int offset = 1; offset <= int'(LastOffset); offset++)
    for (int order = 0; order < 2; order++) begin
      krl_hit_item hits[NumHits];
      krl_hit_item first_older, second_older, short_hit;
      longint unsigned rlast;

      // Older heads on warps 1 and 2, the short read on warp 3 well after them
      foreach (hits[h]) begin
        hits[h] = texture_hit(tex_id, h == NumHits - 1 ? OlderLead : 0);
        hits[h].req.warp = WarpW'(h + 1);
      end
      first_older = hits[0];
      second_older = hits[1];
      short_hit = hits[2];
      attr_mem.script_beats(first_older.req.rec_addr, short_hit.req.rec_addr,
                            '{offset, offset + 2});
      attr_mem.script_beats(second_older.req.rec_addr, short_hit.req.rec_addr,
                            '{offset + 1, offset + 3});

      // Both orders of accept, so that either older hit can hold the lower tag
      send_queue.push_back(hits[order]);
      send_queue.push_back(hits[1-order]);
      send_queue.push_back(short_hit);
      drain();
      attr_mem.scripts.delete();
      rounds++;

      // The beat pattern must have been produced as scripted
      rlast = attr_reads[short_hit.req.rec_addr].rlast_cycle;
      if (attr_reads[first_older.req.rec_addr].first_beat_cycle != rlast + 64'(offset) ||
          attr_reads[second_older.req.rec_addr].first_beat_cycle != rlast + 64'(offset + 1) ||
          attr_reads[first_older.req.rec_addr].rlast_cycle != rlast + 64'(offset + 2) ||
          attr_reads[second_older.req.rec_addr].rlast_cycle != rlast + 64'(offset + 3))
        tb_error($sformatf(
                 "latency_contend: beats at %0d %0d %0d %0d, meant RLAST %0d plus %0d to %0d",
                 attr_reads[first_older.req.rec_addr].first_beat_cycle,
                 attr_reads[second_older.req.rec_addr].first_beat_cycle,
                 attr_reads[first_older.req.rec_addr].rlast_cycle,
                 attr_reads[second_older.req.rec_addr].rlast_cycle,
                 rlast,
                 offset,
                 offset + 3
                 ));

      foreach (hits[h]) begin
        hit_latency_t result;
        if (!bound_hit("latency_contend", hits[h], result)) continue;
        measured++;
        if (hits[h] != short_hit) begin
          if (result.extra > older_worst) older_worst = result.extra;
          if (result.extra > 40) older_over++;
          continue;
        end
        if (result.ar_to_rlast != 64'(latencies[i]))
          tb_error($sformatf(
                   "latency_contend: read answered in %0d cycles, expected %0d",
                   result.ar_to_rlast,
                   latencies[i]
                   ));
        if (result.extra > worst) begin
          worst = result.extra;
          worst_offset = offset;
        end
        if (latency_trace != 0 && result.extra > 40)
          print_hit_latency("latency_contend", short_hit, result, 0, NumHits);
      end
      scoreboard.returned.delete();
    end
    $display("latency_contend: L%0d worst %0d beyond the read, older reads %0d cycles after",
             latencies[i], worst, worst_offset);
    figures = {figures, $sformatf(" L%0d %0d", latencies[i], worst)};
    if (worst > 40) over = {over, $sformatf(" L%0d %0d", latencies[i], worst)};
  end
  attr_mem.fixed_latency = 0;

  $display("FIGURES latency_contend: worst cycles beyond the read of the short-read hit:%s%s %0d",
           figures, ", of the older hits", older_worst);
  if (measured != rounds * NumHits)
    tb_error($sformatf("latency_contend: %0d of %0d hits measured", measured, rounds * NumHits));
  if (over != "")
    tb_error({"latency_contend: short-read hit over 40 cycles beyond the read at", over});
  if (older_over != 0)
    tb_error($sformatf(
             "latency_contend: %0d older hits over 40 cycles beyond the read, worst %0d",
             older_over,
             older_worst
             ));
endtask

// A short-read hit cut by reset at every cycle from its accept to past its response, then a
// new hit on the same tag. Tags come out of reset in one order, so the first hit accepted
// after each reset takes the same tag, and its ARID (the tag mod 16) must agree. The new hit
// is compared against the model like every other, so a row left by the cut hit would show.
task automatic test_reset_tag_reuse();
  localparam int unsigned LastOffset = 72;
  logic [TexIdW-1:0] tex_id = scene.ColdTexBase + 16'h6900;
  int unsigned compared_ids = 0, answered_before_reset = 0;
  longint unsigned limit;
  knobs.hits = 0;
  latency_record = 1;
  start();
  attr_mem.fixed_latency = 2;
  desc_mem.fixed_latency = 2;

  for (int offset = 1; offset <= int'(LastOffset); offset++) begin
    krl_hit_item cut = texture_hit(tex_id, 0);
    krl_hit_item fresh = texture_hit(tex_id, 0);
    int unsigned pulse = 1 + offset % 3;
    bit cut_read;
    cut.req.secondary   = 1'b1;
    fresh.req.secondary = 1'b1;

    // The cut hit is the first after a reset
    assert_reset();
    send_queue.push_back(cut);
    release_reset(pulse);
    limit = cycle + 100;
    while (cut.accept_cycle == 0 && cycle < limit) @(posedge clk);
    if (cut.accept_cycle == 0) begin
      tb_error($sformatf("reset_tag_reuse: hit after reset not accepted (offset %0d)", offset));
      continue;
    end
    while (cycle < cut.accept_cycle + 64'(offset)) @(posedge clk);
    if (cut.returned) answered_before_reset++;
    assert_reset();

    // New hit in the first cycle after reset
    send_queue.push_back(fresh);
    release_reset(pulse);
    drain();
    if (!fresh.returned) tb_error($sformatf("reset_tag_reuse: no response (offset %0d)", offset));
    cut_read = attr_reads.exists(cut.req.rec_addr) &&
        attr_reads[cut.req.rec_addr].ar_cycle >= cut.accept_cycle;
    if (cut_read && attr_reads.exists(fresh.req.rec_addr)) begin
      compared_ids++;
      if (attr_reads[cut.req.rec_addr].id != attr_reads[fresh.req.rec_addr].id)
        tb_error($sformatf(
                 "reset_tag_reuse: ARID %0d after reset, %0d before it (offset %0d)",
                 attr_reads[fresh.req.rec_addr].id,
                 attr_reads[cut.req.rec_addr].id,
                 offset
                 ));
    end
  end
  attr_mem.fixed_latency = 0;
  desc_mem.fixed_latency = 0;

  $display("reset_tag_reuse: %0d resets, %0d cut hits already answered, %0d ARIDs compared",
           LastOffset, answered_before_reset, compared_ids);
  if (compared_ids + 2 < LastOffset)
    tb_error($sformatf("reset_tag_reuse: only %0d ARIDs compared", compared_ids));
  if (answered_before_reset == 0 || answered_before_reset + 8 > LastOffset)
    tb_error($sformatf(
             "reset_tag_reuse: %0d of %0d cut hits answered before reset, so the resets missed the hit's span",
             answered_before_reset,
             LastOffset
             ));
endtask
