// Reorder buffer unit testbench, standing in for the intake and the cone update
module tb_krl_rob
  import krl_pkg::*;
#(
    parameter int unsigned Warps = KrlCfgDefault.num_warps
);

  function automatic krl_cfg_t with_warps(krl_cfg_t base, int unsigned warps);
    krl_cfg_t cfg;
    cfg = base;
    cfg.num_warps = warps;
    return cfg;
  endfunction

  localparam krl_cfg_t Cfg = with_warps(KrlCfgDefault, Warps);
  localparam int unsigned NumTags = Cfg.num_tags;
  // Ordering domains, one per warp list, and the warps the request field can name
  localparam int unsigned NumWarps = Cfg.num_warps;
  localparam int unsigned AllWarps = 2 ** WarpW;
  localparam int unsigned NumLanes = 2 ** LaneW;
  localparam int unsigned TagW = tag_w(Cfg);
  localparam longint ResultGap = 2;
  localparam longint HeadLatency = 2;
  localparam int unsigned HeadSettle = 3;
  localparam int unsigned DrainLimit = 20000;

  class Hit;
    int unsigned tag;
    int unsigned warp;
    int unsigned lane;
    longint      ready_cycle;
    longint      done_cycle;
    bit          done;
    bit          freed;
    krl_result_t result;
  endclass

  typedef enum int {
    ModeIdle,
    ModeSpread,
    ModeFewWarps,
    ModeBursts
  } mode_e;

  logic                       clk;
  logic                       rst_n = 1'b1;
  logic                       append_valid;
  logic         [   TagW-1:0] append_tag;
  logic         [  WarpW-1:0] append_warp;
  logic         [  LaneW-1:0] append_lane;
  logic                       res_valid;
  logic         [   TagW-1:0] res_tag;
  krl_result_t                res;
  logic         [NumTags-1:0] head;
  logic                       free_valid;
  logic         [   TagW-1:0] free_tag;
  logic                       rsp_valid;
  logic                       rsp_ready;
  krl_hit_rsp_t               rsp;

  krl_rob #(
      .Cfg      (Cfg),
      .hit_rsp_t(krl_hit_rsp_t)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .append_valid_i(append_valid),
      .append_tag_i  (append_tag),
      .append_warp_i (append_warp),
      .append_lane_i (append_lane),
      .res_valid_i   (res_valid),
      .res_tag_i     (res_tag),
      .res_i         (res),
      .head_o        (head),
      .free_valid_o  (free_valid),
      .free_tag_o    (free_tag),
      .rsp_valid_o   (rsp_valid),
      .rsp_ready_i   (rsp_ready),
      .rsp_o         (rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Outputs are checked in reset once a clock edge has seen it
  int unsigned reset_edges;

  always @(posedge clk) begin
    if (!rst_n) reset_edges <= reset_edges + 1;
    else reset_edges <= 0;
  end

  // Model state, queued by ordering domain
  Hit           rsp_queue         [NumWarps] [$];
  Hit           free_queue        [NumWarps] [$];
  Hit           owner             [ NumTags];
  Hit           waiting           [       $];
  int unsigned  pool              [       $];

  // Traffic knobs
  mode_e        mode;
  int unsigned  append_percent;
  int unsigned  ready_percent;
  int unsigned  delay_max;
  int unsigned  burst_warp;
  int unsigned  burst_lane;

  // Directed requests for the next cycle
  bit           want_append;
  int unsigned  want_warp;
  int unsigned  want_lane;
  bit           want_result;
  int unsigned  want_tag;
  bit           hold_ready;
  bit           ready_level;

  // Observation
  longint       cycle;
  longint       last_result_drive;
  longint       transfer_cycles   [       $];
  int unsigned  quiet_cycles;
  bit           prev_valid;
  bit           prev_ready;
  krl_hit_rsp_t prev_rsp;
  int unsigned  errors;
  int unsigned  responses;
  int unsigned  appends;
  int unsigned  same_cycle_hits;
  int unsigned  dropped;
  bit           release_now;
  int unsigned  probe_warp;
  int unsigned  probe_list;
  bit           probe_on;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // A hit's ordering domain is the low bits of its warp
  function automatic int unsigned domain(int unsigned warp);
    return warp % NumWarps;
  endfunction

  // A random warp of the given domain, over the whole warp field
  function automatic int unsigned alias_warp(int unsigned d);
    if (NumWarps == AllWarps) return d;
    return d + NumWarps * $urandom_range(AllWarps / NumWarps - 1);
  endfunction

  function automatic krl_result_t random_result();
    krl_result_t r;
    r.status    = krl_status_e'($urandom_range(2 ** StatusW - 1));
    r.lod       = krl_lod_t'($urandom());
    r.lod_minor = krl_lod_t'($urandom());
    r.axis_u    = AxisW'($urandom());
    r.axis_v    = AxisW'($urandom());
    r.w_out     = $urandom();
    r.gamma_out = $urandom();
    return r;
  endfunction

  function automatic void model_reset();
    for (int unsigned w = 0; w < NumWarps; w++) begin
      rsp_queue[w].delete();
      free_queue[w].delete();
    end
    waiting.delete();
    pool.delete();
    for (int unsigned t = 0; t < NumTags; t++) begin
      owner[t] = null;
      pool.push_back(t);
    end
  endfunction

  function automatic int unsigned live_count();
    return NumTags - pool.size();
  endfunction

  function automatic bit model_idle();
    bit idle;
    idle = pool.size() == NumTags && waiting.size() == 0;
    for (int unsigned w = 0; w < NumWarps; w++) begin
      idle &= rsp_queue[w].size() == 0 && free_queue[w].size() == 0;
    end
    return idle;
  endfunction

  // Response and free checks
  function automatic void check_outputs();
    if (prev_valid && !prev_ready) begin
      if (!rsp_valid) fail("response withdrawn under backpressure");
      else if (rsp !== prev_rsp) fail("response changed under backpressure");
    end

    if (rsp_valid && rsp_ready) begin
      Hit h;
      int unsigned w;
      int unsigned d;
      w = int'(rsp.warp);
      d = domain(w);
      responses++;
      transfer_cycles.push_back(cycle);
      if (rsp_queue[d].size() == 0) begin
        fail($sformatf("response for warp %0d with nothing outstanding", w));
      end else begin
        h = rsp_queue[d].pop_front();
        if (w != h.warp) begin
          fail($sformatf("tag %0d of warp %0d returned as warp %0d", h.tag, h.warp, w));
        end
        if (!h.done) fail($sformatf("warp %0d tag %0d returned before its result", w, h.tag));
        if (!h.freed) fail($sformatf("warp %0d tag %0d returned before its free", w, h.tag));
        if (int'(rsp.lane) != h.lane) begin
          fail($sformatf("warp %0d tag %0d lane %0d, expected %0d", w, h.tag, rsp.lane, h.lane));
        end
        if (rsp.status !== h.result.status) fail($sformatf("warp %0d status mismatch", w));
        if (rsp.lod !== h.result.lod) fail($sformatf("warp %0d lod mismatch", w));
        if (rsp.lod_minor !== h.result.lod_minor) fail($sformatf("warp %0d lod_minor mismatch", w));
        if (rsp.axis_u !== h.result.axis_u) fail($sformatf("warp %0d axis_u mismatch", w));
        if (rsp.axis_v !== h.result.axis_v) fail($sformatf("warp %0d axis_v mismatch", w));
        if (rsp.w_out !== h.result.w_out) fail($sformatf("warp %0d w_out mismatch", w));
        if (rsp.gamma_out !== h.result.gamma_out) fail($sformatf("warp %0d gamma_out mismatch", w));
      end
    end
  endfunction

  function automatic int check_free();
    Hit h;
    if (!free_valid) return -1;
    h = owner[free_tag];
    if (h == null) begin
      fail($sformatf("free of tag %0d that is not in use", free_tag));
      return -1;
    end
    if (free_queue[domain(h.warp)].size() == 0 || free_queue[domain(h.warp)][0] != h) begin
      fail($sformatf("tag %0d of warp %0d freed out of order", free_tag, h.warp));
      return -1;
    end
    if (!h.done || cycle <= h.done_cycle) begin
      fail($sformatf("tag %0d freed before its result", free_tag));
    end
    void'(free_queue[domain(h.warp)].pop_front());
    h.freed = 1'b1;
    owner[free_tag] = null;
    return int'(free_tag);
  endfunction

  // Head hint, exact once nothing has moved for a few cycles
  function automatic void check_head();
    logic [NumTags-1:0] expected;
    if (free_valid || append_valid || !rst_n) begin
      quiet_cycles = 0;
      return;
    end
    quiet_cycles++;
    if (quiet_cycles < HeadSettle) return;
    expected = '0;
    for (int unsigned w = 0; w < NumWarps; w++) begin
      if (free_queue[w].size() != 0) expected[free_queue[w][0].tag] = 1'b1;
    end
    if (head !== expected) fail("head hint does not match the warp heads");
  endfunction

  // Appends
  function automatic void drive_append();
    Hit h;
    int unsigned index;
    bit go;
    int unsigned w;
    int unsigned lane;
    append_valid = 1'b0;
    go = 1'b0;
    if (want_append) begin
      go = 1'b1;
      w = want_warp;
      lane = want_lane;
      want_append = 1'b0;
      if (pool.size() == 0) begin
        fail("directed append with no free tag");
        return;
      end
    end else if (mode != ModeIdle && pool.size() != 0 && $urandom_range(99) < append_percent) begin
      go   = 1'b1;
      lane = $urandom_range(NumLanes - 1);
      case (mode)
        ModeFewWarps: w = alias_warp($urandom_range(1));
        ModeBursts: begin
          w = burst_warp;
          lane = burst_lane;
          burst_lane++;
          if (burst_lane == NumLanes) begin
            burst_lane = 0;
            burst_warp = $urandom_range(AllWarps - 1);
          end
        end
        default: w = $urandom_range(AllWarps - 1);
      endcase
    end
    if (!go) return;
    index = $urandom_range(pool.size() - 1);
    h = new();
    h.tag = pool[index];
    pool.delete(index);
    h.warp = w;
    h.lane = lane;
    h.done = 1'b0;
    h.freed = 1'b0;
    h.ready_cycle = cycle + 1 + longint'($urandom_range(delay_max));
    owner[h.tag] = h;
    rsp_queue[domain(w)].push_back(h);
    free_queue[domain(w)].push_back(h);
    waiting.push_back(h);
    append_valid = 1'b1;
    append_tag   = TagW'(h.tag);
    append_warp  = WarpW'(w);
    append_lane  = LaneW'(lane);
    appends++;
  endfunction

  // Results, at most one every ResultGap cycles
  function automatic void drive_result();
    int candidates[$];
    int pick;
    Hit h;
    res_valid = 1'b0;
    if (cycle - last_result_drive < ResultGap) return;
    if (want_result) begin
      h = owner[want_tag];
      want_result = 1'b0;
      if (h == null || h.done) begin
        fail($sformatf("directed result for tag %0d that is not waiting", want_tag));
        return;
      end
      pick = -1;
      foreach (waiting[i]) if (waiting[i] == h) pick = i;
      if (pick >= 0) waiting.delete(pick);
    end else begin
      if (mode == ModeIdle) return;
      foreach (waiting[i]) if (waiting[i].ready_cycle <= cycle) candidates.push_back(i);
      if (candidates.size() == 0) return;
      pick = candidates[$urandom_range(candidates.size()-1)];
      h = waiting[pick];
      waiting.delete(pick);
    end
    h.done = 1'b1;
    h.done_cycle = cycle;
    h.result = random_result();
    res_valid = 1'b1;
    res_tag = TagW'(h.tag);
    res = h.result;
    last_result_drive = cycle;
  endfunction

  // One clock of testbench activity. Inputs are driven and outputs checked on
  // the falling edge, so a handshake seen here completes on the next rising edge.
  event stepped;
  bit   started = 1'b0;

  function automatic void step_work();
    int freed;
    cycle++;
    if (release_now) begin
      rst_n = 1'b1;
      release_now = 1'b0;
    end
    if (!rst_n) begin
      if (reset_edges != 0 && (rsp_valid || free_valid)) fail("output valid during reset");
      return;
    end

    rsp_ready = hold_ready ? ready_level : ($urandom_range(99) < ready_percent);
    check_outputs();
    freed = check_free();
    if (probe_on && want_append && want_warp == probe_warp &&
        dut.u_lists.grant[probe_list] && !dut.u_lists.second_valid[probe_list]) begin
      same_cycle_hits++;
    end
    drive_append();
    drive_result();
    check_head();
    if (freed >= 0) pool.push_back(freed);
    prev_valid = rsp_valid;
    prev_ready = rsp_ready;
    prev_rsp   = rsp;
  endfunction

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

  task automatic drain();
    int unsigned count;
    mode_e saved;
    saved = mode;
    mode  = ModeIdle;
    count = 0;
    // Idle mode sends no random results, so the waiting hits get theirs here.
    while (!model_idle() || rsp_valid) begin
      if (waiting.size() != 0 && !want_result) begin
        want_result = 1'b1;
        want_tag = waiting[$urandom_range(waiting.size()-1)].tag;
      end
      step();
      count++;
      if (count > DrainLimit) begin
        fail("drain timed out");
        $fatal(1, "rob testbench hung");
      end
    end
    run(HeadSettle + 2);
    if (head !== '0) fail("head hint not clear when idle");
    mode = saved;
  endtask

  task automatic append_now(int unsigned w, int unsigned lane);
    want_append = 1'b1;
    want_warp   = w;
    want_lane   = lane;
    step();
  endtask

  task automatic result_now(int unsigned tag);
    while (cycle + 1 - last_result_drive < ResultGap) step();
    want_result = 1'b1;
    want_tag = tag;
    step();
  endtask

  // Asserted half a cycle after the last falling edge, released on a falling edge
  task automatic apply_reset(int unsigned cycles);
    #2;
    rst_n = 1'b0;
    append_valid = 1'b0;
    res_valid = 1'b0;
    rsp_ready = 1'b0;
    repeat (cycles) step();
    for (int unsigned w = 0; w < NumWarps; w++) dropped += rsp_queue[w].size();
    model_reset();
    prev_valid = 1'b0;
    prev_ready = 1'b0;
    quiet_cycles = 0;
    last_result_drive = cycle - ResultGap;
    release_now = 1'b1;
  endtask

  // Latency of a result for a warp head to the response
  task automatic test_latency();
    Hit h;
    longint res_at;
    longint worst;
    worst = 0;
    hold_ready = 1'b1;
    ready_level = 1'b1;
    for (int unsigned k = 0; k < 4; k++) begin
      append_now(k + 3, k);
      h = rsp_queue[domain(k+3)][$];
      run(4);
      result_now(h.tag);
      res_at = last_result_drive;
      while (!rsp_valid) begin
        step();
        if (cycle - res_at > 10) break;
      end
      if (cycle - res_at > worst) worst = cycle - res_at;
      if (cycle - res_at != HeadLatency) begin
        fail($sformatf("head latency %0d, expected %0d", cycle - res_at, HeadLatency));
      end
      drain();
    end
    $display("latency: result to response valid in %0d cycles at most", worst);
    hold_ready = 1'b0;
  endtask

  // Rule: an append to a warp whose only tag retires in that cycle is the new head
  task automatic test_same_cycle();
    Hit tags[$];
    probe_on = 1'b1;
    hold_ready = 1'b1;
    ready_level = 1'b1;
    for (int unsigned length = 1; length <= 3; length++) begin
      for (int unsigned offset = 0; offset <= 6; offset++) begin
        probe_warp = 7 + length;
        probe_list = domain(probe_warp);
        tags.delete();
        for (int unsigned i = 0; i < length; i++) begin
          append_now(probe_warp, i);
          tags.push_back(rsp_queue[probe_list][$]);
        end
        run(2);
        for (int i = int'(length) - 1; i >= 0; i--) result_now(tags[i].tag);
        run(offset);
        append_now(probe_warp, 31);
        run(3);
        result_now(rsp_queue[probe_list][$].tag);
        drain();
      end
    end
    if (same_cycle_hits == 0)
      fail("append in the retire cycle of a warp's only tag never occurred");
    $display("same-cycle append and retire: %0d occurrences", same_cycle_hits);
    probe_on   = 1'b0;
    hold_ready = 1'b0;
  endtask

  // Responses on consecutive clocks once heads are done and ready is high
  task automatic test_throughput(bit one_warp, int unsigned count);
    longint first;
    int unsigned base;
    hold_ready  = 1'b1;
    ready_level = 1'b0;
    for (int unsigned i = 0; i < count; i++) begin
      append_now(one_warp ? 21 : $urandom_range(AllWarps - 1), i % NumLanes);
    end
    while (waiting.size() != 0) begin
      result_now(waiting[$urandom_range(waiting.size()-1)].tag);
    end
    run(4);
    transfer_cycles.delete();
    base = responses;
    ready_level = 1'b1;
    while (responses - base < count) begin
      step();
      if (transfer_cycles.size() != 0 && cycle - transfer_cycles[0] > 2 * count) break;
    end
    if (transfer_cycles.size() != count) begin
      fail($sformatf("throughput: %0d of %0d responses", transfer_cycles.size(), count));
    end else begin
      first = transfer_cycles[0];
      if (transfer_cycles[$] - first != longint'(count) - 1) begin
        fail($sformatf(
             "throughput: %0d responses took %0d cycles", count, transfer_cycles[$] - first + 1));
      end
    end
    if (transfer_cycles.size() != 0) begin
      $display("throughput, %0s: %0d responses in %0d cycles",
               one_warp ? "one warp" : "mixed warps", count,
               transfer_cycles[$] - transfer_cycles[0] + 1);
    end
    drain();
    hold_ready = 1'b0;
  endtask

  // Warps that share a list
  // A hit of another warp of the same domain is appended between hits of warp
  // 1, and the results come back out of order, so it must retire between its
  // neighbours.
  task automatic test_alias();
    Hit tags[$];
    int unsigned warps[4];
    int unsigned order[4];
    hold_ready = 1'b1;
    ready_level = 1'b1;
    warps = '{1, 1, 1 + NumWarps, 1};
    order = '{2, 1, 3, 0};
    for (int unsigned first = 0; first < 4; first++) begin
      tags.delete();
      for (int unsigned i = 0; i < 4; i++) begin
        append_now(warps[i], i);
        tags.push_back(rsp_queue[domain(warps[i])][$]);
        run(2);
      end
      for (int unsigned i = 0; i < 4; i++) result_now(tags[order[(first+i)%4]].tag);
      drain();
    end
    hold_ready = 1'b0;
  endtask

  // Random traffic in one mode
  task automatic test_random(mode_e m, int unsigned cycles, int unsigned app, int unsigned ready,
                             int unsigned delay);
    longint start;
    int unsigned base;
    longint occupancy;
    mode = m;
    append_percent = app;
    ready_percent = ready;
    delay_max = delay;
    burst_warp = $urandom_range(AllWarps - 1);
    burst_lane = 0;
    start = cycle;
    base = responses;
    occupancy = 0;
    for (int unsigned i = 0; i < cycles; i++) begin
      step();
      occupancy += longint'(live_count());
    end
    $display("random %s: %0d responses in %0d cycles, mean tags in use %0.1f", m.name(),
             responses - base, cycle - start, real'(occupancy) / real'(cycles));
    drain();
    mode = ModeIdle;
  endtask

  // Reset in the middle of traffic, then an append in the first cycle after it
  task automatic test_reset();
    mode = ModeSpread;
    append_percent = 60;
    ready_percent = 50;
    delay_max = 30;
    run(300);
    apply_reset(3);
    mode = ModeIdle;
    append_now(4, 9);
    run(2);
    result_now(rsp_queue[domain(4)][$].tag);
    drain();
    mode = ModeSpread;
    run(300);
    drain();
    mode = ModeIdle;
  endtask

  initial begin
    errors = 0;
    responses = 0;
    appends = 0;
    same_cycle_hits = 0;
    dropped = 0;
    release_now = 1'b0;
    cycle = 0;
    last_result_drive = -ResultGap;
    quiet_cycles = 0;
    mode = ModeIdle;
    append_percent = 0;
    ready_percent = 100;
    delay_max = 0;
    want_append = 1'b0;
    want_result = 1'b0;
    hold_ready = 1'b0;
    ready_level = 1'b1;
    probe_on = 1'b0;
    prev_valid = 1'b0;
    prev_ready = 1'b0;
    prev_rsp = '0;
    append_valid = 1'b0;
    append_tag = '0;
    append_warp = '0;
    append_lane = '0;
    res_valid = 1'b0;
    res_tag = '0;
    res = '0;
    rsp_ready = 1'b0;
    model_reset();
    reset_edges = 0;
    started = 1'b1;

    rst_n = 1'b0;
    run(3);
    release_now = 1'b1;

    $display("%0d warp lists, warps 0 to %0d", NumWarps, AllWarps - 1);
    test_latency();
    if (NumWarps < AllWarps) test_alias();
    test_same_cycle();
    test_throughput(1'b1, NumLanes);
    test_throughput(1'b0, 100);
    test_random(ModeSpread, 20000, 50, 70, 200);
    test_random(ModeSpread, 20000, 100, 100, 120);
    test_random(ModeFewWarps, 20000, 50, 50, 60);
    test_random(ModeFewWarps, 10000, 90, 95, 10);
    test_random(ModeBursts, 20000, 100, 80, 150);
    test_random(ModeBursts, 10000, 100, 20, 40);
    test_reset();

    $display("appends %0d, responses %0d, errors %0d", appends, responses, errors);
    if (errors != 0 || responses != appends - dropped) begin
      $display("FAIL");
      $fatal(1, "rob testbench failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
