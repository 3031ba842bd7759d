// Sampler tags unit testbench, standing in for the address unit, the fill unit and the data unit
module tb_krl_smp_tags
  import krl_smp_pkg::*;
#(
    parameter int unsigned Lines = KrlSmpCfgDefault.num_lines,
    parameter int unsigned Ways  = KrlSmpCfgDefault.num_ways,
    parameter int unsigned Depth = KrlSmpCfgDefault.quad_depth
);

  function automatic krl_smp_cfg_t with_size(krl_smp_cfg_t base, int unsigned lines,
                                             int unsigned ways, int unsigned depth);
    krl_smp_cfg_t cfg;
    cfg = base;
    cfg.num_lines = lines;
    cfg.num_ways = ways;
    cfg.quad_depth = depth;
    return cfg;
  endfunction

  localparam krl_smp_cfg_t Cfg = with_size(KrlSmpCfgDefault, Lines, Ways, Depth);
  localparam int unsigned BankLines = Lines / NumBanks;
  localparam int unsigned NumSets = BankLines / Ways;
  localparam int unsigned SetW = NumSets > 1 ? $clog2(NumSets) : 1;
  localparam int unsigned KeyW = LineAddrW + 2;
  localparam int unsigned QuadW = $bits(krl_smp_addr_quad_t);
  localparam int unsigned Latency = 2;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned StallLimit = 5000;
  localparam int unsigned FullSetHold = 100;

  // A cached line is keyed by its line address and texel size
  typedef logic [KeyW-1:0] key_t;

  typedef struct {
    int unsigned slot;
    longint      due;
  } read_t;

  typedef struct {
    longint cycle;
    int     reason;
  } loss_t;

  typedef enum int {
    LostEvict,
    LostInvalidate,
    LostError
  } loss_e;

  logic                                          clk;
  logic                                          rst_n = 1'b1;
  logic                                          quad_valid;
  logic                                          quad_ready;
  krl_smp_addr_quad_t                            quad;
  logic                                          entry_push;
  krl_smp_quad_entry_t                           entry;
  logic                                          entry_full;
  logic                [NumBanks-1:0]            fill_push;
  krl_smp_fill_req_t   [NumBanks-1:0]            fill_req;
  logic                [NumBanks-1:0]            fill_full;
  logic                [NumBanks-1:0]            release_valid;
  logic                [NumBanks-1:0][LineW-1:0] release_line;
  logic                                          fill_error;
  logic                [   LineW-1:0]            fill_error_line;
  logic                                          invalidate;
  logic                [     BankW:0]            lookups;
  logic                [     BankW:0]            misses;

  krl_smp_tags #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .quad_valid_i     (quad_valid),
      .quad_ready_o     (quad_ready),
      .quad_i           (quad),
      .entry_push_o     (entry_push),
      .entry_o          (entry),
      .entry_full_i     (entry_full),
      .fill_push_o      (fill_push),
      .fill_req_o       (fill_req),
      .fill_full_i      (fill_full),
      .release_valid_i  (release_valid),
      .release_line_i   (release_line),
      .fill_error_i     (fill_error),
      .fill_error_line_i(fill_error_line),
      .invalidate_i     (invalidate),
      .lookups_o        (lookups),
      .misses_o         (misses)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Line slots, as the model sees them
  key_t                                slot_key             [   Lines];
  bit                                  slot_fresh           [   Lines];
  int unsigned                         slot_count           [   Lines];
  bit                                  slot_present         [   Lines];
  longint                              slot_alloc_cycle     [   Lines];
  int unsigned                         slot_allocs          [   Lines];
  longint                              slot_release_cycle   [   Lines];
  loss_t                               lost                 [   key_t];

  // Quads accepted and not yet pushed, the quad FIFO and the fill unit
  krl_smp_addr_quad_t                  expected             [       $];
  longint                              accept_cycle         [       $];
  logic                [ NumBanks-1:0] fresh_at_accept      [       $];
  krl_smp_quad_entry_t                 fifo                 [       $];
  int unsigned                         fill_queue           [NumBanks] [$];
  read_t                               reads                [       $];

  // Traffic knobs
  logic                [LineAddrW-1:0] pool                 [NumBanks] [$];
  int unsigned                         quad_percent;
  int unsigned                         line_percent;
  int unsigned                         empty_percent;
  int unsigned                         cross_percent;
  krl_smp_texel_e                      main_size;
  int unsigned                         size_percent;
  int unsigned                         pop_percent;
  int unsigned                         entry_full_percent;
  int unsigned                         fill_full_percent;
  int unsigned                         fill_depth;
  int unsigned                         ar_percent;
  int unsigned                         read_min;
  int unsigned                         read_max;
  int unsigned                         error_percent;
  int unsigned                         invalidate_per_mille;

  // Directed quads, sent ahead of random ones
  krl_smp_addr_quad_t                  directed             [       $];
  bit                                  quad_held;

  // Observation
  longint                              cycle;
  longint                              last_push;
  int unsigned                         errors;
  int unsigned                         accepted;
  int unsigned                         pushed;
  int unsigned                         dropped;
  int unsigned                         hits;
  int unsigned                         pending_hits;
  int unsigned                         allocs;
  int unsigned                         hit_prev_alloc;
  int unsigned                         miss_after_loss      [       3];
  int unsigned                         miss_since_accept    [       3];
  int unsigned                         hit_at_loss;
  int unsigned                         full_set_cycles;
  int unsigned                         fill_full_cycles;
  int unsigned                         entry_full_cycles;
  int unsigned                         released;
  int unsigned                         failed_fills;
  int unsigned                         invalidates;
  longint                              lookups_total;
  longint                              misses_total;
  longint                              lookups_lost;
  longint                              misses_lost;
  logic                [      BankW:0] lookups_expected;
  logic                [      BankW:0] misses_expected;
  int                                  latency_min;
  int                                  latency_max;
  bit                                  release_now;
  bit                                  started;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Placement rules
  function automatic int unsigned set_of(logic [LineAddrW-1:0] addr);
    logic [SetW-1:0] set;
    if (NumSets == 1) return 0;
    set = addr[1+:SetW] ^ addr[1+SetW+:SetW] ^ addr[1+2*SetW+:SetW] ^ addr[1+3*SetW+:SetW];
    return int'(set);
  endfunction

  function automatic int unsigned slot_bank(int unsigned slot);
    return slot / BankLines;
  endfunction

  function automatic int unsigned slot_set(int unsigned slot);
    return (slot % BankLines) / Ways;
  endfunction

  function automatic key_t key_of(krl_smp_addr_quad_t q, int unsigned bank);
    return {q.line_addr[bank], q.texel_size};
  endfunction

  // The fresh slot of a key in a bank, or -1
  function automatic int fresh_slot(int unsigned bank, key_t key);
    int found;
    found = -1;
    for (int unsigned s = bank * BankLines; s < (bank + 1) * BankLines; s++) begin
      if (slot_fresh[s] && slot_key[s] == key) begin
        if (found >= 0) fail($sformatf("key %h fresh in slots %0d and %0d", key, found, s));
        found = int'(s);
      end
    end
    return found;
  endfunction

  function automatic bit set_referenced(int unsigned bank, int unsigned set);
    for (int unsigned w = 0; w < Ways; w++) begin
      if (slot_count[bank*BankLines+set*Ways+w] == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A way that is unused or stale and has had no references for two clocks, which covers the
  // clock that the tags take to apply a release
  function automatic bit free_way_left(int unsigned bank, int unsigned set);
    for (int unsigned w = 0; w < Ways; w++) begin
      int unsigned s;
      s = bank * BankLines + set * Ways + w;
      if (!slot_fresh[s] && slot_count[s] == 0 && slot_release_cycle[s] < cycle - 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void lose(int unsigned slot, loss_e reason);
    if (!slot_fresh[slot]) return;
    slot_fresh[slot] = 1'b0;
    lost[slot_key[slot]] = '{cycle: cycle, reason: int'(reason)};
  endfunction

  function automatic void model_reset();
    for (int unsigned s = 0; s < Lines; s++) begin
      slot_fresh[s] = 1'b0;
      slot_count[s] = 0;
      slot_present[s] = 1'b0;
      slot_alloc_cycle[s] = -10;
      slot_release_cycle[s] = -10;
    end
    lost.delete();
    dropped += expected.size();
    expected.delete();
    accept_cycle.delete();
    fresh_at_accept.delete();
    fifo.delete();
    for (int unsigned b = 0; b < NumBanks; b++) fill_queue[b].delete();
    reads.delete();
    directed.delete();
    quad_held = 1'b0;
    // Counts of the last push before a reset are cleared with it
    lookups_lost += longint'(lookups_expected);
    misses_lost += longint'(misses_expected);
    lookups_expected = '0;
    misses_expected  = '0;
  endfunction

  function automatic bit model_idle();
    bit idle;
    idle = expected.size() == 0 && fifo.size() == 0 && reads.size() == 0 && !quad_held;
    for (int unsigned b = 0; b < NumBanks; b++) idle &= fill_queue[b].size() == 0;
    return idle;
  endfunction

  // Random addresses of the given sets, bank by bank
  function automatic logic [LineAddrW-1:0] addr_in_set(int unsigned set);
    logic [LineAddrW-1:0] addr;
    addr = LineAddrW'({$urandom(), $urandom()});
    addr[LineAddrW-1-:8] = 8'h5A;
    if (NumSets > 1) addr[1+:SetW] = addr[1+:SetW] ^ SetW'(set_of(addr) ^ set);
    return addr;
  endfunction

  function automatic void make_pool(int unsigned count, int unsigned sets);
    int unsigned first;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      pool[b].delete();
      first = $urandom_range(NumSets - 1);
      for (int unsigned i = 0; i < count; i++) begin
        pool[b].push_back(addr_in_set((first + $urandom_range(sets - 1)) % NumSets));
      end
    end
  endfunction

  function automatic krl_smp_addr_quad_t random_payload();
    logic [QuadW-1:0] bits;
    krl_smp_addr_quad_t q;
    for (int unsigned i = 0; i < (QuadW + 31) / 32; i++) bits = {bits[QuadW-33:0], $urandom()};
    q = bits;
    q.texel_size = main_size;
    q.line_valid = '0;
    return q;
  endfunction

  function automatic krl_smp_addr_quad_t random_quad();
    krl_smp_addr_quad_t q;
    int unsigned source;
    q = random_payload();
    if ($urandom_range(99) < size_percent) q.texel_size = krl_smp_texel_e'($urandom_range(2));
    if ($urandom_range(99) < empty_percent) return q;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      source = $urandom_range(99) < cross_percent ? $urandom_range(NumBanks - 1) : b;
      q.line_valid[b] = $urandom_range(99) < line_percent;
      q.line_addr[b] = pool[source][$urandom_range(pool[source].size()-1)];
    end
    return q;
  endfunction

  // Inputs for one cycle, from the model state before it
  function automatic void drive_inputs();
    int due  [$];
    int pick;

    // Quad, held until taken
    if (!quad_held) begin
      if (directed.size() != 0) begin
        quad = directed.pop_front();
        quad_held = 1'b1;
      end else if (quad_percent != 0 && $urandom_range(99) < quad_percent) begin
        quad = random_quad();
        quad_held = 1'b1;
      end
    end
    quad_valid = quad_held;

    // Quad FIFO: the head is read once all its lines are present, and its references drop
    entry_full = fifo.size() >= Depth || $urandom_range(99) < entry_full_percent;
    release_valid = '0;
    release_line = '0;
    if (fifo.size() != 0 && $urandom_range(99) < pop_percent) begin
      bit ready;
      ready = 1'b1;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (fifo[0].line_valid[b] && !slot_present[int'(fifo[0].line[b])]) ready = 1'b0;
      end
      if (ready) begin
        release_valid = fifo[0].line_valid;
        release_line  = fifo[0].line;
        void'(fifo.pop_front());
      end
    end

    // Fill queues and reads, one completion per clock
    for (int unsigned b = 0; b < NumBanks; b++) begin
      fill_full[b] = fill_queue[b].size() >= fill_depth || $urandom_range(99) < fill_full_percent;
    end
    fill_error = 1'b0;
    fill_error_line = '0;
    foreach (reads[i]) if (reads[i].due <= cycle) due.push_back(i);
    if (due.size() != 0) begin
      int unsigned slot;
      pick = due[$urandom_range(due.size()-1)];
      slot = reads[pick].slot;
      reads.delete(pick);
      slot_present[slot] = 1'b1;
      if ($urandom_range(99) < error_percent) begin
        fill_error = 1'b1;
        fill_error_line = LineW'(slot);
      end
    end

    invalidate = $urandom_range(999) < invalidate_per_mille;
  endfunction

  // The entry pushed this cycle against the oldest accepted quad and the model's lines
  function automatic void check_push();
    krl_smp_addr_quad_t q;
    logic [NumBanks-1:0] was_fresh;
    lookups_expected = '0;
    misses_expected  = '0;
    if (!entry_push) begin
      if (fill_push != '0) fail("fill push without an entry push");
      return;
    end
    if (expected.size() == 0) begin
      fail("entry pushed with no quad accepted");
      return;
    end
    q = expected.pop_front();
    if (entry_full) fail("entry pushed while the quad FIFO is full");
    if (cycle - accept_cycle[0] < longint'(Latency)) fail("entry pushed before its latency");
    if (int'(cycle - accept_cycle[0]) < latency_min) latency_min = int'(cycle - accept_cycle[0]);
    if (int'(cycle - accept_cycle[0]) > latency_max) latency_max = int'(cycle - accept_cycle[0]);
    void'(accept_cycle.pop_front());
    was_fresh = fresh_at_accept.pop_front();
    if (entry.tag !== q.tag || entry.texels !== q.texels || entry.line_valid !== q.line_valid) begin
      fail("entry does not carry the oldest accepted quad");
    end
    pushed++;

    for (int unsigned b = 0; b < NumBanks; b++) begin
      key_t key;
      int unsigned slot;
      int found;
      if (!q.line_valid[b]) begin
        if (fill_push[b]) fail($sformatf("fill push in bank %0d for an invalid line", b));
        continue;
      end
      lookups_expected++;
      key  = key_of(q, b);
      slot = int'(entry.line[b]);
      if (slot >= Lines || slot_bank(slot) != b) begin
        fail($sformatf("bank %0d line slot %0d outside its bank", b, slot));
        continue;
      end
      if (slot_set(slot) != set_of(q.line_addr[b])) begin
        fail($sformatf(
             "bank %0d key %h in set %0d, expected %0d",
             b,
             key,
             slot_set(
                 slot
             ),
             set_of(
                 q.line_addr[b]
             )
             ));
      end
      found = fresh_slot(b, key);
      if (found >= 0) begin
        if (fill_push[b]) fail($sformatf("bank %0d allocated key %h that is cached", b, key));
        if (slot != found) fail($sformatf("bank %0d hit slot %0d, cached in %0d", b, slot, found));
        hits++;
        if (!slot_present[slot]) pending_hits++;
        if (slot_alloc_cycle[slot] == cycle - 1) hit_prev_alloc++;
        if (invalidate || (fill_error && fill_error_line == LineW'(slot))) hit_at_loss++;
      end else begin
        if (!fill_push[b]) begin
          fail($sformatf("bank %0d hit slot %0d for key %h that is not cached", b, slot, key));
        end else if (fill_full[b]) begin
          fail($sformatf("fill push in bank %0d while its queue is full", b));
        end
        if (fill_req[b].line != entry.line[b] || fill_req[b].addr != q.line_addr[b] ||
            fill_req[b].texel_size != q.texel_size) begin
          fail($sformatf("bank %0d fill request does not match the entry", b));
        end
        if (slot_count[slot] != 0) begin
          fail($sformatf(
               "bank %0d allocated slot %0d with %0d references", b, slot, slot_count[slot]));
        end
        if (lost.exists(key) && lost[key].cycle == cycle - 1) miss_after_loss[lost[key].reason]++;
        if (was_fresh[b] && lost.exists(key)) miss_since_accept[lost[key].reason]++;
        if (slot_fresh[slot] && free_way_left(b, slot_set(slot))) begin
          fail($sformatf("bank %0d evicted slot %0d while its set has a free way", b, slot));
        end
        lose(slot, LostEvict);
        slot_key[slot] = key;
        slot_fresh[slot] = 1'b1;
        slot_present[slot] = 1'b0;
        slot_alloc_cycle[slot] = cycle;
        slot_allocs[slot]++;
        fill_queue[b].push_back(slot);
        allocs++;
        misses_expected++;
      end
      slot_count[slot]++;
    end
  endfunction

  // Events of this cycle that come after the push
  function automatic void apply_events();
    logic [NumBanks-1:0] now_fresh;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (release_valid[b]) begin
        if (slot_count[int'(release_line[b])] == 0) fail("testbench released an unreferenced line");
        else slot_count[int'(release_line[b])]--;
        slot_release_cycle[int'(release_line[b])] = cycle;
        released++;
      end
    end
    if (fill_error) begin
      lose(int'(fill_error_line), LostError);
      failed_fills++;
    end
    if (invalidate) begin
      for (int unsigned s = 0; s < Lines; s++) lose(s, LostInvalidate);
      invalidates++;
    end

    // Quad input
    if (quad_valid && quad_ready) begin
      expected.push_back(quad);
      accept_cycle.push_back(cycle);
      for (int unsigned b = 0; b < NumBanks; b++) begin
        now_fresh[b] = quad.line_valid[b] && fresh_slot(b, key_of(quad, b)) >= 0;
      end
      fresh_at_accept.push_back(now_fresh);
      quad_held = 1'b0;
      accepted++;
    end

    // Fill queues issue their reads
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (fill_queue[b].size() != 0 && $urandom_range(99) < ar_percent) begin
        reads.push_back('{slot: fill_queue[b].pop_front(),
                        due: cycle + longint'($urandom_range(read_max, read_min))});
      end
    end
  endfunction

  // What holds the oldest waiting quad back, for the summary
  function automatic void observe_stall();
    krl_smp_addr_quad_t q;
    if (expected.size() == 0 || entry_push) return;
    q = expected[0];
    if (entry_full) entry_full_cycles++;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (q.line_valid[b] && fresh_slot(b, key_of(q, b)) < 0) begin
        if (set_referenced(b, set_of(q.line_addr[b]))) full_set_cycles++;
        else if (fill_full[b]) fill_full_cycles++;
      end
    end
  endfunction

  // One clock: inputs are driven on the falling edge and outputs read a step later, so what is
  // seen here completes on the next rising edge
  event stepped;

  task automatic step_work();
    cycle++;
    if (release_now) begin
      rst_n = 1'b1;
      release_now = 1'b0;
    end
    if (!rst_n) begin
      #1;
      if (quad_ready || entry_push || fill_push != '0) fail("transfer offered during reset");
      return;
    end

    drive_inputs();
    #1;
    if (lookups !== lookups_expected || misses !== misses_expected) begin
      fail($sformatf(
           "lookups %0d misses %0d, expected %0d and %0d",
           lookups,
           misses,
           lookups_expected,
           misses_expected
           ));
    end
    lookups_total += longint'(lookups);
    misses_total += longint'(misses);
    observe_stall();
    check_push();
    if (entry_push) begin
      fifo.push_back(entry);
      last_push = cycle;
    end
    apply_events();
    if (expected.size() != 0 && cycle - last_push > longint'(StallLimit)) begin
      fail("no quad entered for too long");
      $fatal(1, "tags testbench hung");
    end
  endtask

  always @(negedge clk) begin
    if (started) begin
      step_work();
      ->stepped;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  function automatic void set_traffic(
      int unsigned quads, int unsigned pops, int unsigned entry_fulls, int unsigned fill_fulls,
      int unsigned ar, int unsigned errs, int unsigned invalidates_per_mille);
    quad_percent = quads;
    pop_percent = pops;
    entry_full_percent = entry_fulls;
    fill_full_percent = fill_fulls;
    ar_percent = ar;
    error_percent = errs;
    invalidate_per_mille = invalidates_per_mille;
  endfunction

  // Stop sending and let every quad, fill and release finish
  task automatic drain();
    int unsigned count;
    set_traffic(0, 100, 0, 0, 100, error_percent, 0);
    count = 0;
    while (!model_idle()) begin
      step();
      count++;
      if (count > DrainLimit) begin
        fail("drain timed out");
        $fatal(1, "tags testbench hung");
      end
    end
    run(3);
    for (int unsigned s = 0; s < Lines; s++) begin
      if (slot_count[s] != 0)
        fail($sformatf("model slot %0d keeps %0d references", s, slot_count[s]));
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned s = 0; s < NumSets; s++) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          if (dut.count_q[b][s][w] != 0) begin
            fail($sformatf(
                 "bank %0d set %0d way %0d keeps count %0d when idle", b, s, w, dut.count_q[b][s][w]
                 ));
          end
        end
      end
    end
  endtask

  // Asserted a little after a falling edge, released on one
  task automatic apply_reset(int unsigned cycles);
    #2;
    rst_n = 1'b0;
    quad_valid = 1'b0;
    release_valid = '0;
    fill_error = 1'b0;
    invalidate = 1'b0;
    repeat (cycles) step();
    model_reset();
    release_now = 1'b1;
  endtask

  // Random traffic over one pool
  task automatic test_random(string name, int unsigned cycles, int unsigned pool_size,
                             int unsigned pool_sets, int unsigned quads, int unsigned pops,
                             int unsigned entry_fulls, int unsigned fill_fulls, int unsigned errs,
                             int unsigned invalidates_per_mille);
    longint start;
    int unsigned base;
    make_pool(pool_size, pool_sets);
    fill_depth = $urandom_range(4, 1);
    read_min = 2;
    read_max = $urandom_range(120, 20);
    line_percent = 80;
    empty_percent = 3;
    cross_percent = 5;
    size_percent = 10;
    main_size = krl_smp_texel_e'($urandom_range(2));
    set_traffic(quads, pops, entry_fulls, fill_fulls, 50, errs, invalidates_per_mille);
    start = cycle;
    base  = pushed;
    run(cycles);
    $display("random %s: %0d quads in %0d cycles", name, pushed - base, cycle - start);
    drain();
  endtask

  // One quad per clock once every line is cached
  task automatic test_throughput();
    longint start;
    int unsigned base;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      pool[b].delete();
      for (int unsigned i = 0; i < Ways; i++) pool[b].push_back(addr_in_set(i % NumSets));
    end
    fill_depth = 4;
    read_min = 20;
    read_max = 60;
    line_percent = 90;
    empty_percent = 0;
    cross_percent = 0;
    size_percent = 0;
    set_traffic(100, 100, 0, 0, 100, 0, 0);
    run(400);
    latency_min = 1000;
    latency_max = 0;
    start = cycle;
    base = pushed;
    run(1000);
    if (pushed - base != 1000) begin
      fail($sformatf("throughput: %0d quads in 1000 cycles", pushed - base));
    end
    if (latency_min != Latency || latency_max != Latency) begin
      fail($sformatf("latency %0d to %0d cycles, expected %0d", latency_min, latency_max, Latency));
    end
    $display("throughput: %0d quads in %0d cycles, latency %0d to %0d cycles", pushed - base,
             cycle - start, latency_min, latency_max);
    drain();
  endtask

  // Every way of every set referenced, then a quad that must wait for a release
  task automatic test_full_set();
    krl_smp_addr_quad_t q;
    int unsigned base;
    int unsigned allocs_before[Lines];
    bit all_once;
    set_traffic(0, 0, 0, 0, 100, 0, 0);
    fill_depth = BankLines + 1;
    read_min   = 2;
    read_max   = 30;
    invalidate = 1'b0;
    for (int unsigned s = 0; s < Lines; s++) allocs_before[s] = slot_allocs[s];
    base = pushed;
    for (int unsigned i = 0; i < BankLines; i++) begin
      q = random_payload();
      q.line_valid = '1;
      for (int unsigned b = 0; b < NumBanks; b++) q.line_addr[b] = addr_in_set(i % NumSets);
      directed.push_back(q);
    end
    run(BankLines + 2 * Latency + 2);
    if (pushed - base != BankLines) begin
      fail($sformatf("full set: %0d of %0d quads entered", pushed - base, BankLines));
    end
    all_once = 1'b1;
    for (int unsigned s = 0; s < Lines; s++) all_once &= slot_allocs[s] == allocs_before[s] + 1;
    if (!all_once) fail("full set: the quads did not take every line once");

    q = random_payload();
    q.line_valid = 4'b0001 << $urandom_range(NumBanks - 1);
    for (int unsigned b = 0; b < NumBanks; b++) q.line_addr[b] = addr_in_set(0);
    directed.push_back(q);
    run(FullSetHold);
    if (pushed - base != BankLines) fail("full set: a quad entered with every way referenced");
    drain();
    if (pushed - base != BankLines + 1) fail("full set: the waiting quad did not enter");
    $display("full set: %0d quads took every line, and the next waited %0d cycles", BankLines,
             FullSetHold);
  endtask

  // Reset in the middle of traffic, then a quad in the first cycle after it
  task automatic test_reset();
    make_pool(2 * Ways, 2);
    set_traffic(80, 30, 10, 10, 50, 5, 5);
    run(500);
    apply_reset(3);
    set_traffic(0, 100, 0, 0, 100, 0, 0);
    directed.push_back(random_quad());
    step();
    if (quad_ready) fail("quad ready in the first cycle after reset");
    drain();
    set_traffic(80, 30, 10, 10, 50, 5, 5);
    run(500);
    drain();
  endtask

  initial begin
    errors = 0;
    accepted = 0;
    pushed = 0;
    dropped = 0;
    hits = 0;
    pending_hits = 0;
    allocs = 0;
    hit_prev_alloc = 0;
    miss_after_loss = '{0, 0, 0};
    miss_since_accept = '{0, 0, 0};
    hit_at_loss = 0;
    full_set_cycles = 0;
    fill_full_cycles = 0;
    entry_full_cycles = 0;
    released = 0;
    failed_fills = 0;
    invalidates = 0;
    lookups_total = 0;
    misses_total = 0;
    latency_min = 1000;
    latency_max = 0;
    cycle = 0;
    last_push = 0;
    release_now = 1'b0;
    for (int unsigned s = 0; s < Lines; s++) slot_allocs[s] = 0;
    lookups_expected = '0;
    misses_expected  = '0;
    model_reset();
    dropped = 0;
    lookups_lost = 0;
    misses_lost = 0;
    quad = '0;
    quad_valid = 1'b0;
    entry_full = 1'b0;
    fill_full = '0;
    release_valid = '0;
    release_line = '0;
    fill_error = 1'b0;
    fill_error_line = '0;
    invalidate = 1'b0;
    main_size = KrlSmpTexel4;
    fill_depth = 2;
    set_traffic(0, 100, 0, 0, 100, 0, 0);
    started = 1'b1;

    rst_n   = 1'b0;
    run(3);
    release_now = 1'b1;

    $display("%0d lines, %0d sets of %0d ways per bank, quad FIFO of %0d", Lines, NumSets, Ways,
             Depth);
    test_throughput();
    test_full_set();
    test_random("hits", 20000, Ways, NumSets, 90, 90, 5, 5, 0, 0);
    test_random("conflicts", 20000, 3 * Ways, 1, 90, 20, 5, 5, 3, 2);
    test_random("mixed", 30000, 2 * Ways * NumSets, NumSets, 70, 50, 20, 20, 5, 5);
    test_random("invalidates", 20000, 2 * Ways, 2, 80, 40, 10, 10, 10, 30);
    test_random("backpressure", 20000, Ways + 2, 2, 100, 30, 50, 50, 3, 3);
    test_random("fill errors", 10000, 2 * Ways, 2, 100, 100, 0, 0, 40, 0);
    test_full_set();
    test_reset();

    $display("quads accepted %0d, pushed %0d, dropped at reset %0d", accepted, pushed, dropped);
    $display("lookups %0d (hits %0d, on pending lines %0d), allocations %0d, releases %0d",
             hits + allocs, hits, pending_hits, allocs, released);
    $display(
        "counted lookups %0d, misses %0d, cleared by a reset before they were counted %0d and %0d",
        lookups_total, misses_total, lookups_lost, misses_lost);
    $display("failed fills %0d, invalidates %0d", failed_fills, invalidates);
    $display("hits on the previous quad's allocation %0d, in the cycle the line goes stale %0d",
             hit_prev_alloc, hit_at_loss);
    $display("misses a cycle after an eviction %0d, an invalidate %0d, a failed fill %0d",
             miss_after_loss[LostEvict], miss_after_loss[LostInvalidate],
             miss_after_loss[LostError]);
    $display(
        "misses on a key lost after its quad came in, by eviction %0d, invalidate %0d, failed fill %0d",
        miss_since_accept[LostEvict], miss_since_accept[LostInvalidate],
        miss_since_accept[LostError]);
    $display("stall cycles: set fully referenced %0d, fill queue full %0d, quad FIFO full %0d",
             full_set_cycles, fill_full_cycles, entry_full_cycles);

    if (accepted != pushed + dropped) fail("quads lost or duplicated");
    if (lookups_total + lookups_lost != longint'(hits) + longint'(allocs)) begin
      fail("lookup count differs from the model");
    end
    if (misses_total + misses_lost != longint'(allocs)) fail("miss count differs from the model");
    if (hit_prev_alloc == 0) fail("no hit on the previous quad's allocation");
    if (miss_since_accept[LostEvict] == 0) fail("no miss on a key evicted after its quad came in");
    if (miss_since_accept[LostInvalidate] == 0) begin
      fail("no miss on a key invalidated after its quad came in");
    end
    if (miss_since_accept[LostError] == 0) fail("no miss on a key failed after its quad came in");
    if (pending_hits == 0 || full_set_cycles == 0 || fill_full_cycles == 0) begin
      fail("a stall or pending-hit case never occurred");
    end
    if (errors != 0) begin
      $display("FAIL");
      $fatal(1, "tags testbench failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
