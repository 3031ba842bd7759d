// Corner tests of krl_tb

// Descriptor port events, in the cycle numbering of the scoreboard
int unsigned desc_reads_of[logic [AddrW-1:0]];
longint unsigned desc_returns_of[int unsigned][$];
int unsigned error_stall_cycles[16];

always @(posedge clk) begin
  if (rst_n) begin
    if (desc_arvalid && desc_arready) begin
      if (desc_reads_of.exists(desc_araddr)) desc_reads_of[desc_araddr]++;
      else desc_reads_of[desc_araddr] = 1;
    end
    if (desc_rvalid && desc_rready) desc_returns_of[32'(desc_rid)].push_back(cycle);
    if (hit_rsp_valid && !hit_rsp_ready) error_stall_cycles[hit_rsp.status]++;
  end
end

function automatic int unsigned desc_read_count(logic [AddrW-1:0] address);
  return desc_reads_of.exists(address) ? desc_reads_of[address] : 0;
endfunction

// Pending descriptor read of an address, if any
function automatic krl_axi_txn desc_txn(logic [AddrW-1:0] address);
  foreach (desc_mem.pending[i])
  if (desc_mem.pending[i].address == address) return desc_mem.pending[i];
  return null;
endfunction

// Reset points
typedef enum int {
  ResetAttrBeat,
  ResetDescBeat,
  ResetDescTaken,
  ResetTagsFull,
  ResetHitAccept,
  ResetArStalled,
  ResetRspTaken,
  ResetLookupStalled,
  NumResetPoints
} reset_point_e;

// Waits for the point, sampled at the falling edge, and asserts reset there or just after the
// next rising edge. Returns 0 if the point did not come.
task automatic reset_at(reset_point_e point, output bit reached);
  longint unsigned limit = cycle + 4000;
  bit after_edge = 0;
  reached = 0;
  while (cycle < limit) begin
    @(negedge clk);
    case (point)
      ResetAttrBeat: begin
        reached = attr_rvalid && attr_rready && !attr_rlast;
        after_edge = 1;
      end
      ResetDescBeat: reached = desc_rvalid;
      ResetDescTaken: begin
        reached = desc_rvalid && desc_rready;
        after_edge = 1;
      end
      ResetTagsFull:
      reached = scoreboard.outstanding >= Cfg.num_tags && hit_rsp_valid && !hit_rsp_ready;
      ResetHitAccept: reached = hit_req_valid && hit_req_ready;
      ResetArStalled:
      reached = attr_arvalid && !attr_arready && attr_check.outstanding != 0 &&
          desc_check.outstanding != 0;
      // An even cycle with a tag free, so that only the descriptor cache holds the hit off
      ResetLookupStalled:
      reached = hit_req_valid && !hit_req_ready && cycles_since_reset[0] == 1'b0 &&
          scoreboard.outstanding + 4 < Cfg.num_tags &&
          desc_check.outstanding >= Cfg.num_desc_entries / 2;
      default: begin
        reached = hit_rsp_valid && hit_rsp_ready;
        after_edge = 1;
      end
    endcase
    if (reached) break;
  end
  if (!reached) return;
  if (after_edge) @(posedge clk);
  $display("reset_points: %s, %0d hits, %0d attribute and %0d descriptor reads outstanding, %s",
           point.name(), scoreboard.outstanding, attr_check.outstanding, desc_check.outstanding,
           $sformatf("%0d queries in flight", query_flight.size()));
  assert_reset();
endtask

task automatic test_reset_points();
  int unsigned rounds = 3 * NumResetPoints;
  int unsigned missed = 0;
  knobs.hits = 300;
  knobs.desc_hit_target = 0.6;
  start();

  for (int round = 0; round < int'(rounds); round++) begin
    reset_point_e   point = reset_point_e'(round % NumResetPoints);
    krl_query_req_t first_query;
    logic [31:0] data, written;
    bit error, reached;
    int unsigned first_cycles, answered_before, pulse;

    // Traffic on both masters, the texture unit and, with the gate, the query port. In odd
    // rounds the texture unit and both ARREADYs are high through reset and its first cycle.
    knobs.ready_in_reset = round % 2 == 1;
    knobs.rsp_stall = point == ResetTagsFull ? 1.0 : 0.3;
    knobs.mem_stall = point == ResetArStalled;
    knobs.arready_low = 0.85;
    knobs.r_gap = 0.1;
    knobs.fetch_err = 0.05;
    knobs.desc_err = 0.03;
    if (Cfg.en_gate) program_random_groups(0, 8);
    queue_hits(point == ResetTagsFull ? Cfg.num_tags + 40 : knobs.hits);

    // Every descriptor entry waiting on a slow fill, with more missing textures behind them
    if (point == ResetLookupStalled) begin
      desc_knobs = new();
      desc_knobs.lat_min = 400;
      desc_knobs.lat_max = 400;
      desc_knobs.ready_in_reset = knobs.ready_in_reset;
      desc_mem.knobs = desc_knobs;
      pause_hits();
      for (int i = 0; i < Cfg.num_desc_entries + 16; i++)
      send_queue.push_front(texture_hit(scene.ColdTexBase + TexIdW'(32'h9000 + 128 * round + i), 0
                            ));
      resume_hits();
    end
    if (Cfg.en_gate)
      for (int i = 0; i < 4000; i++) begin
        krl_query_req_t req = random_query($urandom_range(7));
        req.qid[QueryIdW-1] = 1'b0;
        send_query(req);
      end
    wait_cycles($urandom_range(200, 20));

    reset_at(point, reached);
    if (!reached) begin
      missed++;
      tb_error($sformatf("reset_points: %s never reached", point.name()));
      assert_reset();
    end
    query_queue.delete();
    knobs.rsp_stall = 0.2;
    knobs.mem_stall = 0;
    desc_mem.knobs  = knobs;

    // A cached descriptor that outlived reset would now give a wrong size.
    foreach (scene.hot_textures[i]) rewrite_desc(scene.hot_textures[i]);

    // A hit, a query and an APB access in the first cycle after reset
    send_queue.push_front(scene.next_hit());
    if (Cfg.en_gate) begin
      first_query = make_query(3, 1.0e3);
      first_query.qid = 8'h80 | 8'(round);
      send_query(first_query);
    end
    answered_before = query_answered;
    first_cycles = first_cycles_checked;
    pulse = round % 4 == 0 ? 1 : $urandom_range(5, 1);
    repeat (pulse) @(posedge clk);
    #0.1;
    rst_n   = 1'b1;
    written = 32'(14'($urandom_range(1024)));
    case (round % 3)
      0: apb_access(RegId, 1'b0, '0, '0, data, error, 1);
      1: apb_access(RegLodBias, 1'b0, '0, '0, data, error, 1);
      default: begin
        // The first hit is accepted after this write completes, so it must see the new bias.
        apb_access(RegLodBias, 1'b1, written, 4'b1111, data, error, 1);
        regs_shadow.lod_bias = LodW'(written);
        scoreboard.add_regs_candidate(regs_shadow);
      end
    endcase
    if (error || apb_wait_states != 0)
      tb_error($sformatf(
               "reset_points: APB access in the first cycle: PSLVERR %0d, %0d wait states",
               error,
               apb_wait_states
               ));
    if (round % 3 == 0 && data !== KrlIdValue)
      tb_error($sformatf("reset_points: ID reads %h in the first cycle", data));
    if (round % 3 == 1 && data !== lod_word(LodBiasReset))
      tb_error($sformatf("reset_points: LOD_BIAS reads %h in the first cycle", data));
    if (round % 3 == 2) apb_expect(RegLodBias, written, "LOD_BIAS written in the first cycle");

    // Traffic after reset, with errors on both masters
    if (Cfg.en_gate) begin
      wait_queries();
      if (!query_accepted_since_reset || query_first_accept_after_reset != 1)
        tb_error($sformatf(
                 "reset_points: query presented in the first cycle accepted in cycle %0d",
                 query_first_accept_after_reset
                 ));
      if (query_answered != answered_before + 1 || query_log.size() == 0 ||
          query_log[$].req != first_query)
        tb_error("reset_points: the query of the first cycle was not answered once");
    end
    queue_hits(knobs.hits / 2);
    drain();
    if (first_accept_after_reset != 2)
      tb_error($sformatf(
               "reset_points: hit presented in the first cycle accepted in cycle %0d, expected 2",
               first_accept_after_reset
               ));
    if (first_cycles_checked != first_cycles + 1)
      tb_error("reset_points: the first cycle after reset was not checked");
    check_counters();
  end
  knobs.ready_in_reset = 0;
  $display("reset_points: %0d resets, %0d points missed, %0d queries dropped in flight", rounds,
           missed, query_dropped_by_reset);
endtask

// Invalidate against merged misses whose fill is still out
// The descriptor port has its own latency, longer than the attribute reads, so the merged hits
// wait on the fill alone. The invalidate is timed against the fill's return edge.
krl_knobs desc_knobs;

krl_hit_item wave_first;

task automatic invalidate_wave(logic [TexIdW-1:0] tex_id, int unsigned count);
  for (int i = 0; i < int'(count); i++) begin
    send_queue.push_back(texture_hit(tex_id, 0));
    if (i == 0) wave_first = send_queue[$];
    if (i == 1)
      send_queue.push_back(case_hit(krl_cases::NumNamed + $urandom_range(krl_cases::NumFields - 1)
                           ));
  end
endtask

// New descriptor contents, then an invalidate started just after the current edge, which
// completes two edges later, as software would do it. Hits accepted from the rewrite until the
// write completes may see the old or the new contents, and later hits only the new. The next
// wave is queued in the access phase, so that its first hit is presented from the completing
// edge and can be accepted in the cycle right after it.
// An invalidate of every entry also changes the other textures in use.
logic [TexIdW-1:0] invalidate_others[$];

task automatic timed_invalidate(logic [TexIdW-1:0] tex_id, bit all_textures, int error_mode,
                                int unsigned wave, output longint unsigned done_cycle);
  logic [31:0] data;
  bit error;
  logic [TexIdW-1:0] changed[$];
  desc_words_t old_desc[$];
  bit old_error[$];
  longint unsigned rewrite_cycle = cycle;
  krl_hit_item item;

  changed.push_back(tex_id);
  if (all_textures) foreach (invalidate_others[i]) changed.push_back(invalidate_others[i]);
  foreach (changed[i]) begin
    logic [AddrW-1:0] address = scene.desc_address(changed[i]);
    desc_words_t words;
    memory.read_desc(address, words);
    old_desc.push_back(words);
    old_error.push_back(memory.response(address) [1]);
    rewrite_desc(changed[i]);
  end
  memory.set_response(scene.desc_address(tex_id), error_mode == 2 ? AxiRespDecerr : RespOkay);

  apb_setup(RegInvalidate, 1'b1, all_textures ? 32'h8000_0000 : 32'(tex_id), 4'b1111);
  @(posedge clk);
  #0.1;
  invalidate_wave(tex_id, wave);
  apb_complete(data, error);
  done_cycle = cycle - 1;
  if (error) tb_error("invalidate_merged: PSLVERR on INVALIDATE");

  scoreboard.add_desc_candidate(tex_id, all_textures, desc_base_shadow);
  for (int warp = 0; warp < 32; warp++)
    foreach (scoreboard.pending[warp][i]) begin
      item = scoreboard.pending[warp][i];
      if (item.accept_cycle < rewrite_cycle) continue;
      foreach (changed[k])
      if (item.req.tex_id == changed[k])
        item.predict(scoreboard.model, item.regs, old_desc[k], old_error[k]);
    end
endtask

task automatic test_invalidate_merged();
  int offsets[] = '{-120, -40, -8, -3, -2, -1, 0, 1, 2, 3, 8, 40};
  int unsigned landed[int];
  int unsigned rounds = 4 * offsets.size();
  int unsigned missing_reads = 0;
  int unsigned next_cycle_accepts = 0;
  knobs.hits = 0;
  knobs.lat_min = 10;
  knobs.lat_max = 40;
  knobs.rsp_stall = 0.1;
  desc_knobs = new();
  desc_knobs.lat_min = 160;
  desc_knobs.lat_max = 160;
  desc_mem.knobs = desc_knobs;
  start();

  for (int round = 0; round < int'(rounds); round++) begin
    logic [TexIdW-1:0] tex_id = scene.ColdTexBase + TexIdW'(32'h7000 + round);
    logic [TexIdW-1:0] other_id = scene.ColdTexBase + TexIdW'(32'h7800 + round);
    logic [AddrW-1:0] address = scene.desc_address(tex_id);
    logic [AddrW-1:0] other_address = scene.desc_address(other_id);
    int offset = offsets[round%offsets.size()];
    bit all_textures = (round / offsets.size()) % 2 == 1;
    int error_mode = $urandom_range(2);
    bit third_wave = coin();
    krl_axi_txn fill;
    longint unsigned limit, done_cycle, first_done, target, ar_cycle, returned = 0;
    krl_hit_item first_after;
    int unsigned reads_before, other_reads_before, accepted_before;
    int unsigned first_wave = $urandom_range(10, 4);

    // First wave merges on one slow fill, which fails in error mode 1.
    scene.ensure_desc(tex_id);
    if (error_mode == 1) memory.set_response(address, coin() ? AxiRespSlverr : AxiRespDecerr);
    accepted_before = scoreboard.accepted;
    invalidate_wave(tex_id, first_wave);
    repeat (3) send_queue.push_back(scene.next_hit());

    // With an invalidate of every entry, a second texture waits on its own fill, and it and
    // the frequently used textures change too.
    invalidate_others = scene.hot_textures;
    invalidate_others.push_back(other_id);
    if (all_textures) repeat ($urandom_range(6, 3)) send_queue.push_back(texture_hit(other_id, 0));
    limit = cycle + 400;
    do begin
      @(posedge clk);
      #0.1;
      fill = desc_txn(address);
    end while (fill == null && cycle < limit);
    if (fill == null) begin
      tb_error($sformatf("invalidate_merged: no fill for texture %h", tex_id));
      drain();
      continue;
    end
    ar_cycle = cycle - 1;

    // The invalidate completes offset edges from the edge that takes the fill's beat. An
    // access started just after edge e completes at edge e + 2, and the beat is taken at
    // memory cycle due + 1.
    target   = longint'(fill.due_cycle) + 64'(offset) - 1;
    while (desc_mem.cycle < target) begin
      @(posedge clk);
      #0.1;
    end
    if (scoreboard.accepted - accepted_before < 2)
      tb_error("invalidate_merged: fewer than two hits merged before the invalidate");
    // Later hits of the texture must fetch again.
    reads_before = desc_read_count(address);
    other_reads_before = desc_read_count(other_address);
    timed_invalidate(tex_id, all_textures, error_mode, $urandom_range(8, 2), first_done);
    first_after = wave_first;
    if (all_textures) begin
      repeat ($urandom_range(4, 2)) send_queue.push_back(texture_hit(other_id, 0));
      repeat (4) send_queue.push_back(scene.next_hit());
    end
    if (third_wave) begin
      limit = cycle + 400;
      while (desc_read_count(address) == reads_before && cycle < limit) @(posedge clk);
      wait_cycles($urandom_range(120));
      timed_invalidate(tex_id, coin(), error_mode, $urandom_range(6, 2), done_cycle);
    end
    drain();

    if (first_after.accept_cycle == first_done + 1) next_cycle_accepts++;

    // Offset at which the first invalidate landed
    foreach (desc_returns_of[fill.id][i])
    if (returned == 0 && desc_returns_of[fill.id][i] > ar_cycle)
      returned = desc_returns_of[fill.id][i];
    if (returned == 0)
      tb_error($sformatf("invalidate_merged: fill of texture %h never returned", tex_id));
    else begin
      int landed_offset = int'(longint'(first_done) - longint'(returned));
      if (landed.exists(landed_offset)) landed[landed_offset]++;
      else landed[landed_offset] = 1;
    end
    if (all_textures && desc_read_count(other_address) == other_reads_before) begin
      missing_reads++;
      tb_error($sformatf(
               "invalidate_merged: texture %h not read again after an invalidate of every entry",
               other_id
               ));
    end
    if (desc_read_count(address) < reads_before + (third_wave ? 2 : 1)) begin
      missing_reads++;
      tb_error($sformatf(
               "invalidate_merged: texture %h read %0d times after the first invalidate, %s",
               tex_id,
               desc_read_count(
                   address
               ) - reads_before,
               $sformatf(
                   "expected %0d", third_wave ? 2 : 1
               )
               ));
    end
  end
  desc_mem.knobs = knobs;

  foreach (landed[offset])
    $display(
        "invalidate_merged: %0d invalidates completed %0d edges from the fill's return",
        landed[offset],
        offset
    );
  $display("invalidate_merged: %0d rounds with a hit of the texture accepted in the cycle %s",
           next_cycle_accepts, "after the invalidate");
  if (next_cycle_accepts < rounds / 4)
    tb_error("invalidate_merged: too few hits accepted in the cycle after an invalidate");
  for (int offset = -1; offset <= 1; offset++)
    if (!landed.exists(offset))
      tb_error($sformatf("invalidate_merged: no invalidate landed %0d edges from a fill", offset));
  check_counters();
endtask

// SLVERR and DECERR on both masters while the texture unit holds the response port
task automatic test_error_backpressure();
  knobs.hits = 2400;
  knobs.fetch_err = 0.3;
  knobs.desc_err = 0.2;
  knobs.rsp_stall = 0.6;
  knobs.long_stall = 0.003;
  knobs.long_stall_max = 1200;
  knobs.mem_stall = 1;
  knobs.r_gap = 0.2;
  knobs.arready_low = 0.2;
  knobs.lat_min = 20;
  knobs.lat_max = 250;
  foreach (error_stall_cycles[i]) error_stall_cycles[i] = 0;
  start();

  for (int part = 0; part < 8; part++) begin
    logic [TexIdW-1:0] tex_id = scene.PoisonTexBase + TexIdW'(part);
    knobs.many_textures = part >= 4;
    queue_hits(knobs.hits / 8);

    // Hits merged on one failing fill, some with failing records too
    for (int i = 0; i < 10; i++) begin
      krl_hit_item item = scene.random_triangle();
      item.req.tex_id = tex_id;
      scene.ensure_desc(tex_id);
      if (i % 3 == 0) scene.inject_fetch_error(item.req.rec_addr);
      send_queue.push_back(item);
    end
    while (send_queue.size() > 100) @(posedge clk);
  end
  counters_mid_traffic = 1;
  drain();
  check_counters();
  $display("error_backpressure: stalled response cycles with fetch error %0d, %s",
           error_stall_cycles[KrlStErrFetch], $sformatf("descriptor error %0d, OK %0d",
                                                        error_stall_cycles[KrlStErrDesc],
                                                        error_stall_cycles[KrlStOk]));
  if (outstanding_max < Cfg.num_tags)
    tb_error($sformatf(
             "error_backpressure: at most %0d hits outstanding, tags never ran out", outstanding_max
             ));
  if (error_stall_cycles[KrlStErrFetch] == 0 || error_stall_cycles[KrlStErrDesc] == 0)
    tb_error("error_backpressure: no fetch or descriptor error held by a stall");
endtask

// Hit port idle for hundreds of cycles, then a burst that takes every tag
task automatic test_quiet_burst();
  int unsigned spacing_checked = 0;
  knobs.hits = 0;
  knobs.desc_hit_target = 1.0;
  start();

  for (int round = 0; round < 10; round++) begin
    int unsigned pattern = round % 3;
    int unsigned count = Cfg.num_tags + $urandom_range(100, 20);
    int unsigned quiet = $urandom_range(1500, 200);
    int unsigned log_start;
    int unsigned single_warp = $urandom_range(31);
    bit drained = round % 2 == 0;
    longint unsigned limit;

    // Quiet hit port, with the last responses held for part of the time
    knobs.rsp_stall = 1.0;
    wait_cycles(quiet / 2);
    knobs.rsp_stall = 0.0;
    wait_cycles(quiet - quiet / 2);
    if (drained) drain();

    // Burst with the texture unit stalled until every tag is taken
    knobs.rsp_stall = 1.0;
    knobs.warp_burst = pattern == 1;
    log_start = accept_log.size();
    for (int i = 0; i < int'(count); i++) begin
      krl_hit_item item = scene.next_hit();
      if (pattern == 2) begin
        item.req.warp = WarpW'(single_warp);
        item.req.lane = LaneW'(i);
      end
      send_queue.push_back(item);
    end
    limit = cycle + 4000;
    while (scoreboard.outstanding < Cfg.num_tags && cycle < limit) @(posedge clk);
    if (scoreboard.outstanding < Cfg.num_tags)
      tb_error(
          $sformatf(
          "quiet_burst: round %0d reached only %0d hits outstanding", round, scoreboard.outstanding
          ));
    wait_cycles($urandom_range(300, 20));
    knobs.rsp_stall = round % 3 == 0 ? 0.0 : 0.3;

    // After a drained quiet period every tag is free, so the first accepts come every two clocks.
    if (drained) begin
      for (int i = log_start + 1; i < log_start + Cfg.num_tags && i < accept_log.size(); i++) begin
        if (accept_log[i] - accept_log[i-1] != 2)
          tb_error($sformatf(
                   "quiet_burst: round %0d accept %0d came %0d cycles after the one before",
                   round,
                   i - log_start,
                   accept_log[i] - accept_log[i-1]
                   ));
        spacing_checked++;
      end
    end
    while (send_queue.size() != 0 || presented != null) @(posedge clk);
    $display("quiet_burst: round %0d, %0d quiet cycles, pattern %0d, %0d hits, %0d outstanding",
             round, quiet, pattern, count, scoreboard.outstanding);
  end
  knobs.warp_burst = 0;
  drain();
  check_counters();
  $display("quiet_burst: %0d accept spacings checked after quiet periods", spacing_checked);
  if (spacing_checked < 4 * (Cfg.num_tags - 1))
    tb_error("quiet_burst: too few accept spacings checked");
endtask

// Queries at one per clock while back-to-back APB writes rewrite the queried group's budget,
// level count and table row, and the hit registers beside them
task automatic stream_write(logic [ApbAddrW-1:0] address, logic [31:0] data);
  logic [31:0] rdata;
  bit error;
  krl_lod_regs_t regs_next = regs_shadow;
  apb_access(address, 1'b1, data, 4'b1111, rdata, error, 1);
  if (error) tb_error($sformatf("query_apb_stream: PSLVERR on a write of %h", address));
  case (address)
    RegLodBias: regs_next.lod_bias = LodW'(data);
    RegNdClamp: regs_next.nd_clamp = LodW'(data);
    default: ;
  endcase
  if (regs_next != regs_shadow) begin
    regs_shadow = regs_next;
    scoreboard.add_regs_candidate(regs_shadow);
  end
endtask

task automatic test_query_apb_stream();
  int unsigned writes = 0, row_writes = 0;
  knobs.hits = 1500;
  knobs.rsp_stall = 0.2;
  start();
  program_random_groups(0, 8);
  queue_hits(knobs.hits);

  for (int round = 0; round < 30; round++) begin
    int unsigned group = $urandom_range(7);
    for (int i = 0; i < 500; i++) send_query(random_query(chance(0.9) ? group : $urandom_range(7)));
    wait_cycles($urandom_range(40, 5));

    // One run of writes, each starting in the cycle after the last completes
    @(posedge clk);
    #0.1;
    for (int i = 0; i < 12; i++) begin
      case ($urandom_range(
          5
      ))
        0: stream_write(budget_address(group), random_budget());
        1: stream_write(levels_address(group), random_count());
        2: begin
          int unsigned level = $urandom_range(15);
          int unsigned run = $urandom_range(16 - level, 1);
          stream_write(RegGateAddr, {20'h0, 4'(level), 2'b00, 6'(group)});
          repeat (run) stream_write(RegGateData, to_fp32(log_uniform(-14.0, 4.0)));
          row_writes += run;
        end
        3: stream_write(RegLodBias, 32'(14'($urandom_range(2048)) - 14'd1024));
        4: stream_write(RegNdClamp, 32'(14'($urandom_range(2048)) - 14'd2560));
        default: stream_write(budget_address($urandom_range(7)), random_budget());
      endcase
      writes++;
    end
    wait_queries();
  end
  $display("query_apb_stream: %0d writes in runs, %0d of them table entries", writes + row_writes,
           row_writes);
  // Back-to-back writes straddle the queries between them, so mostly the query after a run's
  // last write is checked in the cycle after it.
  if (query_after_write < 10)
    tb_error(
        $sformatf(
        "query_apb_stream: only %0d queries checked in the cycle after a write", query_after_write
        ));
  drain();
  check_counters();
endtask
