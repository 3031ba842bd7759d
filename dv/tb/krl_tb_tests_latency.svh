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

// A long stream of hits from warps 1 to 31, one per even cycle where the warps allow it, around
// hits that meet the bound's conditions. Case A sends a hit H with a 60-cycle read on warp 0 and
// then a stream of screened hits (w NaN), case A2 the same H and a stream of cached hits with
// 2-cycle reads, each sent once its warp's previous hit is answered. Case B keeps such a stream
// running while a descriptor fill releases the heads of warps 0 to 7 together, so that the
// dispatcher has fill heads and prompt heads to share its picks between. A stream read with
// the ARID of H waits for H's read in the memory, and the R channel may give a beat of the
// stream ahead of one of H, so these reads take longer than set and are measured as they come.
localparam int unsigned StreamHits = 300;
localparam int unsigned StreamLongRead = 60;
localparam int unsigned StreamFillWarps = 8;
localparam int unsigned StreamAfterFill = 400;

// Accept spacing of a stream, as the mean over its hits
function automatic real stream_spacing(ref krl_hit_item stream[$]);
  if (stream.size() < 2) return 0.0;
  return real'(stream[$].accept_cycle - stream[0].accept_cycle) / real'(stream.size() - 1);
endfunction

// Cached hits of warps first_warp to 31 in turn, each sent when its warp has no hit in flight
// and nothing else waits to be presented, until cycle last_cycle
task automatic send_cached_stream(logic [TexIdW-1:0] tex_id, int unsigned first_warp,
                                  ref longint unsigned last_cycle, ref krl_hit_item stream[$]);
  int unsigned warp = first_warp;
  while (cycle < last_cycle) begin
    if (send_queue.size() == 0 && warp_idle(warp)) begin
      krl_hit_item item = texture_hit(tex_id, 0);
      item.req.warp = WarpW'(warp);
      send_queue.push_back(item);
      stream.push_back(item);
      warp = warp == 31 ? first_warp : warp + 1;
    end
    @(posedge clk);
  end
endtask

function automatic bit fill_done(logic [AddrW-1:0] desc_address);
  return desc_reads.exists(desc_address) && desc_reads[desc_address][0].done;
endfunction

task automatic test_latency_stream();
  logic [TexIdW-1:0] cached_tex = scene.ColdTexBase + 16'h6a00;
  logic [TexIdW-1:0] cold_tex = scene.ColdTexBase + 16'h6b00;
  longint unsigned h_worst[string], stream_worst = 0, cached_worst = 0, fill_worst = 0;
  longint unsigned stream_slowest = 0;
  int unsigned h_over[string], stream_over = 0, stream_measured = 0, cached_over = 0;
  int unsigned cached_measured = 0, fill_heads = 0, fill_late = 0, screened_reads = 0;
  real spacing_a = 0.0, spacing_a2 = 0.0, spacing_b = 0.0;
  string cases[2] = '{"A", "A2"};
  knobs.hits = 0;
  latency_record = 1;
  start();
  attr_mem.fixed_latency = 2;
  desc_mem.fixed_latency = 2;

  send_queue.push_back(texture_hit(cached_tex, 0));
  drain();
  scoreboard.keep_returned = 1;

  // Cases A and A2, with the stream's first accept 2 to 8 cycles after H's
  foreach (cases[c]) begin
    h_worst[cases[c]] = 0;
    h_over[cases[c]]  = 0;
    for (int unsigned round = 0; round < 4; round++) begin
      krl_hit_item head = texture_hit(cached_tex, 0);
      krl_hit_item stream[$];
      hit_latency_t result;
      head.req.warp = '0;
      attr_mem.address_latency[head.req.rec_addr] = StreamLongRead;
      send_queue.push_back(head);

      if (cases[c] == "A") begin
        for (int unsigned i = 0; i < StreamHits; i++) begin
          krl_hit_item item = texture_hit(cached_tex, i == 0 ? round : 0);
          item.req.warp = WarpW'(1 + i % 31);
          item.req.w = 32'h7fc0_0000;
          send_queue.push_back(item);
          stream.push_back(item);
        end
        drain();
        spacing_a = stream_spacing(stream);
        foreach (stream[i]) begin
          if (attr_reads.exists(stream[i].req.rec_addr)) screened_reads++;
          if (stream[i].response_cycle - stream[i].accept_cycle > stream_slowest)
            stream_slowest = stream[i].response_cycle - stream[i].accept_cycle;
        end
      end else begin
        longint unsigned last_cycle = cycle + 64'(2 * StreamHits);
        wait_cycles(2 * round);
        send_cached_stream(cached_tex, 1, last_cycle, stream);
        drain();
        spacing_a2 = stream_spacing(stream);
        foreach (stream[i]) begin
          if (!bound_hit("latency_stream", stream[i], result)) continue;
          stream_measured++;
          if (result.extra > stream_worst) stream_worst = result.extra;
          if (result.extra > 40) stream_over++;
        end
      end

      if (bound_hit("latency_stream", head, result)) begin
        if (result.ar_to_rlast < 64'(StreamLongRead))
          tb_error($sformatf(
                   "latency_stream: H read answered in %0d cycles, at least %0d expected",
                   result.ar_to_rlast,
                   StreamLongRead
                   ));
        $display("latency_stream: case %s round %0d, H %0d cycles beyond its read of %0d (AR to %s",
                 cases[c], round, result.extra, result.read_latency,
                 $sformatf("RLAST %0d)", result.ar_to_rlast));
        if (result.extra > h_worst[cases[c]]) h_worst[cases[c]] = result.extra;
        if (result.extra > 40) h_over[cases[c]]++;
        if (latency_trace != 0 && result.extra > 40)
          print_hit_latency("latency_stream", head, result, 0, 0);
      end else h_over[cases[c]]++;
      scoreboard.returned.delete();
    end
  end
  attr_mem.address_latency.delete();

  // Case B, with fills of 100 to 220 cycles so that the released heads meet the stream at
  // several phases
  for (int unsigned round = 0; round < 4; round++) begin
    logic [AddrW-1:0] desc_address;
    krl_hit_item released[$], stream[$];
    longint unsigned last_cycle = cycle + 100000, fill_rlast = 0;
    bit fill_seen = 0;
    cold_tex++;
    desc_address = scene.desc_address(cold_tex);
    desc_mem.fixed_latency = 100 + 40 * round;
    for (int unsigned warp = 0; warp < StreamFillWarps; warp++) begin
      krl_hit_item item = texture_hit(cold_tex, 0);
      item.req.warp = WarpW'(warp);
      send_queue.push_back(item);
      released.push_back(item);
    end

    // The stream runs until StreamAfterFill cycles after the fill's RLAST
    fork
      send_cached_stream(cached_tex, StreamFillWarps, last_cycle, stream);
      begin
        longint unsigned limit = cycle + 2000;
        while (!fill_done(desc_address) && cycle < limit) @(posedge clk);
        fill_seen = fill_done(desc_address);
        if (fill_seen) fill_rlast = desc_reads[desc_address][0].rlast_cycle;
        last_cycle = cycle + 64'(StreamAfterFill);
      end
    join
    drain();
    if (!fill_seen) begin
      tb_error($sformatf("latency_stream: case B round %0d, no descriptor fill seen", round));
      continue;
    end
    spacing_b = stream_spacing(stream);

    foreach (stream[i]) begin
      hit_latency_t result;
      if (!bound_hit("latency_stream", stream[i], result)) continue;
      cached_measured++;
      if (result.extra > cached_worst) cached_worst = result.extra;
      if (result.extra > 40) begin
        cached_over++;
        if (latency_trace != 0) print_hit_latency("latency_stream", stream[i], result, 0, 0);
      end
    end

    // A fill head still waiting when the stream ends counts as starved
    foreach (released[i]) begin
      longint unsigned waited = released[i].response_cycle - fill_rlast;
      fill_heads++;
      if (!released[i].returned || released[i].response_cycle > stream[$].accept_cycle) begin
        fill_late++;
        $display("latency_stream: case B round %0d, fill head of warp %0d answered at %0d, %s %0d",
                 round, released[i].req.warp, released[i].response_cycle,
                 "after the last stream accept at", stream[$].accept_cycle);
      end
      if (waited > fill_worst) fill_worst = waited;
    end
    $display("latency_stream: case B round %0d, fill RLAST %0d, %0d stream hits %.2f cycles apart",
             round, fill_rlast, stream.size(), spacing_b);
    scoreboard.returned.delete();
  end
  attr_mem.fixed_latency = 0;
  desc_mem.fixed_latency = 0;

  $display("FIGURES latency_stream: case A, H worst %0d beyond the read, %s %.2f cycles apart,",
           h_worst["A"], "screened stream", spacing_a);
  $display("  slowest screened hit %0d cycles from accept to response", stream_slowest);
  $display("FIGURES latency_stream: case A2, H worst %0d, stream worst %0d beyond the read, %s",
           h_worst["A2"], stream_worst, $sformatf("%.2f cycles apart", spacing_a2));
  $display("FIGURES latency_stream: case B, cached hits worst %0d beyond the read, %s %0d",
           cached_worst, "fill heads worst response after the fill's RLAST", fill_worst);

  if (screened_reads != 0)
    tb_error($sformatf("latency_stream: %0d screened hits sent an attribute read", screened_reads));
  foreach (cases[c])
    if (h_over[cases[c]] != 0)
      tb_error($sformatf(
               "latency_stream: case %s, H over 40 cycles beyond the read in %0d of 4 rounds, worst %0d",
               cases[c],
               h_over[cases[c]],
               h_worst[cases[c]]
               ));
  if (stream_over != 0)
    tb_error($sformatf(
             "latency_stream: case A2, %0d of %0d stream hits over 40 cycles beyond the read, worst %0d",
             stream_over,
             stream_measured,
             stream_worst
             ));
  if (cached_over != 0)
    tb_error($sformatf(
             "latency_stream: case B, %0d of %0d cached hits over 40 cycles beyond the read, worst %0d",
             cached_over,
             cached_measured,
             cached_worst
             ));
  if (fill_late != 0)
    tb_error($sformatf(
             "latency_stream: case B, %0d of %0d fill heads not answered before the stream ended",
             fill_late,
             fill_heads
             ));
endtask

// Fill heads under a steady stream. After each reset one hit on each of textures 0 to 3 fills
// the cache. Then warps 24 to 31 each send one hit on texture 200, which one fill releases
// together, and from cycle 40 a cached hit of warps 0 to 23 in turn is offered every even
// cycle for the length of the stream. Records come a fixed number of cycles after AR and the
// fill 100 cycles after its AR.
localparam int unsigned FillStreamWarps = 8;
localparam int unsigned FillStreamFirstWarp = 24;
localparam int unsigned FillStreamStart = 40;
localparam int unsigned FillStreamFill = 100;
localparam logic [TexIdW-1:0] FillStreamColdTex = 16'd200;

// Every hit is answered within this many cycles of its latest event (*Krump-LOD interface*,
// section Latency). We count from acceptance, which comes before the fill that releases the head.
localparam longint unsigned FillWaitLimit = 525824;

// A longer stream may add this much to the worst fill-head wait, for the phase of the stream
localparam longint unsigned FillStreamSlack = 32;

typedef struct {
  int unsigned record_latency;
  int unsigned stream_cycles;
  int unsigned stream_hits;
  int unsigned over;
  int unsigned after_stream;
  longint unsigned worst;
  int unsigned measured;
  int unsigned late;
  longint unsigned late_worst;
} fill_stream_round_t;

// 64 x 64 descriptors, written before any hit can write a drawn one
function automatic void square_desc(logic [TexIdW-1:0] tex_id);
  desc_words_t desc;
  foreach (desc[i]) desc[i] = '0;
  desc[0] = {16'd63, 16'd63};
  memory.write_desc(scene.desc_address(tex_id), desc);
endfunction

task automatic fill_stream_round(bit first, int unsigned record_latency, int unsigned stream_cycles,
                                 output fill_stream_round_t result);
  krl_hit_item heads[$], stream[$], last_of_warp[int unsigned];
  longint unsigned origin, stream_end, limit;
  int unsigned index = 0;

  result = '{default: 0};
  result.record_latency = record_latency;
  result.stream_cycles = stream_cycles;
  if (!first) begin
    assert_reset();
    release_reset(10);
  end
  attr_mem.fixed_latency = 0;
  desc_mem.fixed_latency = 0;

  // Warm-up fills
  for (int unsigned tex = 0; tex < 4; tex++) begin
    krl_hit_item item = texture_hit(TexIdW'(tex), 0);
    item.req.warp = WarpW'(tex);
    send_queue.push_back(item);
  end
  drain();
  attr_mem.fixed_latency = record_latency;
  desc_mem.fixed_latency = FillStreamFill;

  // Fill heads, accepted on cycles 0 to 14
  for (int unsigned k = 0; k < FillStreamWarps; k++) begin
    krl_hit_item item = texture_hit(FillStreamColdTex, 0);
    item.req.warp = WarpW'(FillStreamFirstWarp + k);
    send_queue.push_back(item);
    heads.push_back(item);
  end
  limit = cycle + 1000;
  while (heads[0].accept_cycle == 0 && cycle < limit) @(posedge clk);
  origin = heads[0].accept_cycle;
  if (origin == 0) begin
    tb_error("fill_stream: first fill head not accepted");
    drain();
    return;
  end

  // Stream, queued one ahead so that every even cycle has a hit on offer
  while (cycle + 2 < origin + 64'(FillStreamStart)) @(posedge clk);
  stream_end = origin + 64'(FillStreamStart + stream_cycles);
  while (cycle < stream_end) begin
    if (send_queue.size() == 0) begin
      krl_hit_item item = texture_hit(TexIdW'(index % 4), 0);
      item.req.warp = WarpW'(index % 24);
      send_queue.push_back(item);
      stream.push_back(item);
      index++;
    end
    @(posedge clk);
  end
  drain();
  result.stream_hits = stream.size();

  if (stream[0].accept_cycle != origin + 64'(FillStreamStart))
    tb_error($sformatf(
             "fill_stream: first stream hit accepted %0d cycles after the first fill head, not %0d",
             stream[0].accept_cycle - origin,
             FillStreamStart
             ));
  foreach (heads[k])
    if (heads[k].accept_cycle != origin + 64'(2 * k))
      tb_error($sformatf(
               "fill_stream: fill head %0d accepted %0d cycles after the first, not %0d",
               k,
               heads[k].accept_cycle - origin,
               2 * k
               ));

  // Fill heads against the wait limit
  foreach (heads[k]) begin
    longint unsigned waited = heads[k].response_cycle - heads[k].accept_cycle;
    if (!heads[k].returned) begin
      result.over++;
      continue;
    end
    if (waited > result.worst) result.worst = waited;
    if (waited > FillWaitLimit) result.over++;
    if (heads[k].response_cycle > stream[$].accept_cycle) result.after_stream++;
  end

  // Stream hits under the latency limit: descriptor cached and the previous hit of the warp
  // answered by the accept
  foreach (stream[i]) begin
    hit_latency_t latency;
    string exclusion;
    int unsigned warp = 32'(stream[i].req.warp);
    bit older_waiting = last_of_warp.exists(warp);
    if (older_waiting) older_waiting = last_of_warp[warp].response_cycle > stream[i].accept_cycle;
    last_of_warp[warp] = stream[i];
    latency = classify_hit(stream[i]);
    exclusion = latency_exclusion(stream[i], latency, 32'(older_waiting));
    if (exclusion != "") begin
      note_exclusion(exclusion);
      continue;
    end
    result.measured++;
    if (latency.extra > 40) begin
      result.late++;
      if (latency.extra > result.late_worst) result.late_worst = latency.extra;
    end
  end
  report_exclusions("fill_stream");

  $display("FIGURES fill_stream: reads %0d, stream %0d cycles (%0d hits), %s %0d of %0d, %s %0d",
           record_latency, stream_cycles, stream.size(), "fill heads over the limit", result.over,
           FillStreamWarps, "worst wait", result.worst);
  $display("  %0d fill heads answered after the last stream accept, %0d of %0d %s",
           result.after_stream, result.late, result.measured,
           "stream hits under the latency limit over it");
  foreach (heads[k])
    $display(
        "fill_stream: warp %0d accepted %0d, answered %0d cycles later",
        heads[k].req.warp,
        heads[k].accept_cycle - origin,
        heads[k].response_cycle - heads[k].accept_cycle
    );
endtask

task automatic test_fill_stream();
  int unsigned record_latencies[2] = '{61, 2};
  int unsigned stream_lengths[2] = '{6000, 12000};
  fill_stream_round_t rounds[$];
  string over = "", growth = "", late = "";
  int unsigned over_rounds = 0, measured = 0;
  knobs.hits = 0;
  latency_record = 1;
  for (int unsigned tex = 0; tex < 4; tex++) square_desc(TexIdW'(tex));
  square_desc(FillStreamColdTex);
  start();

  foreach (record_latencies[r]) begin
    fill_stream_round_t shorter;
    foreach (stream_lengths[n]) begin
      fill_stream_round_t result;
      fill_stream_round(rounds.size() == 0, record_latencies[r], stream_lengths[n], result);
      rounds.push_back(result);
      measured += result.measured;
      if (result.over != 0) begin
        over_rounds++;
        over = {
          over,
          $sformatf(
              " reads %0d stream %0d: %0d of %0d, worst %0d;",
              result.record_latency,
              result.stream_cycles,
              result.over,
              FillStreamWarps,
              result.worst
          )
        };
      end
      if (result.late != 0)
        late = {
          late,
          $sformatf(
              " reads %0d stream %0d: %0d of %0d, worst %0d;",
              result.record_latency,
              result.stream_cycles,
              result.late,
              result.measured,
              result.late_worst
          )
        };
      if (n != 0 && result.worst > shorter.worst + FillStreamSlack)
        growth = {
          growth,
          $sformatf(
              " reads %0d: %0d after %0d cycles, %0d after %0d;",
              result.record_latency,
              shorter.worst,
              shorter.stream_cycles,
              result.worst,
              result.stream_cycles
          )
        };
      shorter = result;
    end
  end
  attr_mem.fixed_latency = 0;
  desc_mem.fixed_latency = 0;

  if (over != "")
    tb_error($sformatf(
             "fill_stream: fill heads over %0d cycles from acceptance in %0d of %0d rounds:%s",
             FillWaitLimit,
             over_rounds,
             rounds.size(),
             over
             ));
  if (growth != "") tb_error({"fill_stream: worst fill-head wait grows with the stream:", growth});
  if (late != "") tb_error({"fill_stream: hits under the latency limit over it:", late});
  if (measured == 0) tb_error("fill_stream: no stream hit met the latency limit's conditions");
endtask
