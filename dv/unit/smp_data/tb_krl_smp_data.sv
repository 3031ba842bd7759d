// Data unit testbench, standing in for the tags, the fill unit and the filter
module tb_krl_smp_data
  import krl_pkg::*;
  import krl_smp_pkg::*;
#(
    parameter int unsigned QuadDepth = KrlSmpCfgDefault.quad_depth,
    parameter int unsigned RspDepth  = KrlSmpCfgDefault.rsp_depth
);

  function automatic krl_smp_cfg_t with_depths(krl_smp_cfg_t base, int unsigned quads,
                                               int unsigned rsps);
    krl_smp_cfg_t cfg;
    cfg = base;
    cfg.quad_depth = quads;
    cfg.rsp_depth = rsps;
    return cfg;
  endfunction

  localparam krl_smp_cfg_t Cfg = with_depths(KrlSmpCfgDefault, QuadDepth, RspDepth);
  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned BankLines = NumLines / NumBanks;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned HalfBytes = BankHalfW / 8;
  localparam int unsigned DrainLimit = 20000;
  localparam longint LatencyMax = 3;

  class Line;
    int unsigned     line;
    longint unsigned addr;
    int unsigned     size;
    int unsigned     refs;
    bit              pending;
    bit              present;
    bit              error;
    int unsigned     beats;
    longint          due_cycle;
  endclass

  class Quad;
    krl_smp_quad_entry_t entry;
    Line                 lines       [NumBanks];
    longint              push_cycle;
    bit                  all_present;
  endclass

  logic                                              clk;
  logic                                              rst_n = 1'b1;
  logic                                              entry_push;
  krl_smp_quad_entry_t                               entry;
  logic                                              entry_full;
  logic                                              wr_en;
  logic                [   LineW-1:0]                wr_line;
  logic                                              wr_half;
  logic                [NumBanks-1:0][BankHalfW-1:0] wr_data;
  logic                                              done;
  logic                [   LineW-1:0]                done_line;
  logic                                              done_error;
  logic                [NumBanks-1:0]                fill_push;
  krl_smp_fill_req_t   [NumBanks-1:0]                fill_req;
  logic                [NumBanks-1:0]                release_valid;
  logic                [NumBanks-1:0][    LineW-1:0] release_line;
  logic                                              out_valid;
  krl_smp_texels_t                                   out;
  logic                                              credit;

  krl_smp_data #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .entry_push_i   (entry_push),
      .entry_i        (entry),
      .entry_full_o   (entry_full),
      .wr_en_i        (wr_en),
      .wr_line_i      (wr_line),
      .wr_half_i      (wr_half),
      .wr_data_i      (wr_data),
      .done_i         (done),
      .done_line_i    (done_line),
      .done_error_i   (done_error),
      .fill_push_i    (fill_push),
      .fill_req_i     (fill_req),
      .release_valid_o(release_valid),
      .release_line_o (release_line),
      .out_valid_o    (out_valid),
      .out_o          (out),
      .credit_i       (credit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned reset_edges;

  always @(posedge clk) begin
    if (!rst_n) reset_edges <= reset_edges + 1;
    else reset_edges <= 0;
  end

  // Model state
  Line         lines            [NumLines];
  Quad         out_queue        [       $];
  Quad         release_queue    [       $];
  Line         filling          [       $];
  int unsigned responses_held;

  // Traffic knobs
  bit          traffic;
  int unsigned push_percent;
  int unsigned hit_percent;
  int unsigned border_percent;
  int unsigned error_percent;
  int unsigned last_percent;
  int unsigned credit_percent;
  int unsigned fill_percent;
  int unsigned lat_max;
  int unsigned burst_len;

  // Observation
  longint      cycle;
  bit          release_now;
  bit          started = 1'b0;
  int unsigned errors;
  int unsigned pushed;
  int unsigned sent;
  int unsigned refill_pushes;
  int unsigned fetch_errors;
  int unsigned dropped;
  longint      latency_max_seen;
  longint      latency_min_seen;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic logic [7:0] mem_byte(longint unsigned byte_addr);
    longint unsigned x;
    x = (byte_addr + 64'h0bad_cafe) * 64'h9E37_79B9_7F4A_7C15;
    return x[47:40] ^ x[23:16];
  endfunction

  function automatic int unsigned tile_log2_width(int unsigned size);
    return size == 2 ? 2 : 3;
  endfunction

  function automatic int unsigned tile_log2_height(int unsigned size);
    return size == 0 ? 3 : 2;
  endfunction

  // Byte of the line that holds texel (tx, ty) of the tile
  function automatic int unsigned texel_byte(int unsigned size, int unsigned tx, int unsigned ty);
    return (1 << size) * (ty * (1 << tile_log2_width(size)) + tx);
  endfunction

  // The line's half row of every bank, from the texel layout of the tile
  function automatic logic [NumBanks-1:0][BankHalfW-1:0] half_rows(Line l, int unsigned half);
    logic [NumBanks-1:0][BankHalfW-1:0] data;
    int unsigned s;
    int unsigned tw;
    data = '0;
    s = 1 << l.size;
    tw = tile_log2_width(l.size);
    for (int unsigned ty = 0; ty < (1 << tile_log2_height(l.size)); ty++) begin
      for (int unsigned tx = 0; tx < (1 << tw); tx++) begin
        int unsigned bank;
        int unsigned entry;
        bank  = (ty % 2) * 2 + tx % 2;
        entry = (ty / 2) * ((1 << tw) / 2) + tx / 2;
        for (int unsigned m = 0; m < s; m++) begin
          int unsigned row_byte;
          int unsigned line_byte;
          row_byte  = entry * s + m;
          line_byte = texel_byte(l.size, tx, ty) + m;
          if (row_byte / HalfBytes == half) begin
            data[bank][(row_byte%HalfBytes)*8+:8] = mem_byte(l.addr * LineBytes + 64'(line_byte));
          end
        end
      end
    end
    return data;
  endfunction

  // Texel value of entry j in data bank d, s bytes at the low end
  function automatic logic [TexelW-1:0] texel_value(Line l, int unsigned d, int unsigned j);
    logic [TexelW-1:0] value;
    int unsigned half_width;
    int unsigned tx;
    int unsigned ty;
    value = '0;
    half_width = (1 << tile_log2_width(l.size)) / 2;
    tx = 2 * (j % half_width) + d % 2;
    ty = 2 * (j / half_width) + d / 2;
    for (int unsigned m = 0; m < (1 << l.size); m++) begin
      value[m*8+:8] = mem_byte(l.addr * LineBytes + 64'(texel_byte(l.size, tx, ty) + m));
    end
    return value;
  endfunction

  function automatic void model_reset();
    for (int unsigned line = 0; line < NumLines; line++) begin
      lines[line] = new();
      lines[line].line = line;
      lines[line].addr = 0;
      lines[line].size = 0;
      lines[line].refs = 0;
      lines[line].pending = 1'b0;
      lines[line].present = 1'b0;
      lines[line].error = 1'b0;
      lines[line].beats = 0;
    end
    out_queue.delete();
    release_queue.delete();
    filling.delete();
    responses_held = 0;
  endfunction

  function automatic bit model_idle();
    return out_queue.size() == 0 && release_queue.size() == 0 && filling.size() == 0;
  endfunction

  function automatic void idle_inputs();
    entry_push = 1'b0;
    entry = '0;
    wr_en = 1'b0;
    wr_line = '0;
    wr_half = 1'b0;
    wr_data = '0;
    done = 1'b0;
    done_line = '0;
    done_error = 1'b0;
    fill_push = '0;
    fill_req = '0;
    credit = 1'b0;
  endfunction

  // Texels to the filter, in push order
  function automatic void check_out();
    Quad q;
    krl_smp_texels_t expected;
    bit fetch_error;
    if (!out_valid) return;
    if (out_queue.size() == 0) begin
      fail("texels with no quad queued");
      return;
    end
    q = out_queue.pop_front();
    fetch_error = 1'b0;
    expected.tag = q.entry.tag;
    expected.border = q.entry.texels.border;
    expected.frac_u = q.entry.texels.frac_u;
    expected.frac_v = q.entry.texels.frac_v;
    for (int unsigned t = 0; t < QuadTexels; t++) begin
      int unsigned bank;
      bank = int'(q.entry.texels.tag_bank[t]);
      expected.texel[t] = '0;
      if (!q.entry.texels.border[t] && q.entry.line_valid[bank]) begin
        expected.texel[t] = texel_value(q.lines[bank], int'(q.entry.texels.data_bank[t]),
                                        int'(q.entry.texels.entry[t]));
      end
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (q.entry.line_valid[bank]) begin
        if (!q.lines[bank].present) fail("texels sent before their line was present");
        fetch_error |= q.lines[bank].error;
      end
    end
    if (fetch_error && expected.tag.status == KrlSmpStOk) expected.tag.status = KrlSmpStFetch;
    if (out !== expected) begin
      fail($sformatf("quad %0d wrong: got %p, expected %p", q.entry.tag.id, out, expected));
    end
    if (q.all_present) begin
      longint latency;
      latency = cycle - q.push_cycle;
      if (latency > latency_max_seen) latency_max_seen = latency;
      if (latency < latency_min_seen) latency_min_seen = latency;
    end
    if (q.entry.tag.last) begin
      responses_held++;
      if (responses_held > RspDepth) fail("last quad sent with no credit");
    end
    fetch_errors += expected.tag.status == KrlSmpStFetch;
    sent++;
  endfunction

  // References dropped, one set per quad that holds lines
  function automatic void check_release();
    Quad q;
    if (release_valid == '0) return;
    if (release_queue.size() == 0) begin
      fail("release with no quad queued");
      return;
    end
    q = release_queue.pop_front();
    if (release_valid !== q.entry.line_valid) fail("release of the wrong tag banks");
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (release_valid[bank]) begin
        if (release_line[bank] !== q.entry.line[bank]) begin
          fail($sformatf(
               "bank %0d released line %0d, expected %0d",
               bank,
               release_line[bank],
               q.entry.line[bank]
               ));
        end
        q.lines[bank].refs--;
      end
    end
  endfunction

  // Fill unit: one beat per clock, lines interleaved, done with the last beat
  function automatic void drive_fill();
    int  candidates[$];
    Line l;
    int  pick;
    wr_en = 1'b0;
    done = 1'b0;
    wr_line = '0;
    wr_half = 1'b0;
    wr_data = '0;
    done_line = '0;
    done_error = 1'b0;
    if (!traffic || $urandom_range(99) >= fill_percent) return;
    foreach (filling[i]) if (filling[i].due_cycle <= cycle) candidates.push_back(i);
    if (candidates.size() == 0) return;
    pick = candidates[$urandom_range(candidates.size()-1)];
    l = filling[pick];
    wr_en = 1'b1;
    wr_line = LineW'(l.line);
    wr_half = l.beats == 1;
    wr_data = half_rows(l, l.beats);
    l.beats++;
    if (l.beats == 2) begin
      l.error = $urandom_range(99) < error_percent;
      done = 1'b1;
      done_line = LineW'(l.line);
      done_error = l.error;
      l.pending = 1'b0;
      l.present = 1'b1;
      filling.delete(pick);
    end
  endfunction

  // A line of one bank for a quad: a hit on a line of that texel size, or a new allocation
  function automatic Line pick_line(int unsigned bank, int unsigned size, output bit alloc);
    int hits[$];
    int frees[$];
    int unsigned line;
    for (int unsigned i = 0; i < BankLines; i++) begin
      Line l;
      l = lines[bank*BankLines+i];
      if ((l.pending || (l.present && !l.error)) && l.size == size) hits.push_back(i);
      if (l.refs == 0 && !l.pending) frees.push_back(i);
    end
    alloc = 1'b0;
    if (hits.size() != 0 && ($urandom_range(99) < hit_percent || frees.size() == 0)) begin
      return lines[bank*BankLines+hits[$urandom_range(hits.size()-1)]];
    end
    if (frees.size() == 0) return null;
    line  = bank * BankLines + frees[$urandom_range(frees.size()-1)];
    alloc = 1'b1;
    return lines[line];
  endfunction

  // Tags: one quad per clock at most, with its allocations
  function automatic void drive_quad();
    Quad q;
    bit alloc[NumBanks];
    int unsigned size;
    int unsigned used[$];
    int unsigned order[$];
    entry_push = 1'b0;
    entry = '0;
    fill_push = '0;
    fill_req = '0;
    if (!traffic || entry_full || $urandom_range(99) >= push_percent) return;
    if (burst_len != 0 && (cycle / longint'(burst_len)) % 2 == 1) return;

    q = new();
    q.entry = '0;
    q.entry.tag.id = SmpIdW'($urandom());
    q.entry.tag.first = 1'($urandom_range(1));
    q.entry.tag.last = $urandom_range(99) < last_percent;
    q.entry.tag.level_weight = WeightW'($urandom());
    q.entry.tag.probes_log2 = AnisoW'($urandom());
    q.entry.tag.format = krl_smp_format_e'($urandom_range(3));
    q.entry.texels.frac_u = SubW'($urandom());
    q.entry.texels.frac_v = SubW'($urandom());
    size = q.entry.tag.format == KrlSmpR8 ? 0 : q.entry.tag.format == KrlSmpRg8 ? 1 : 2;

    // Screened quads read nothing
    if ($urandom_range(99) < 5) begin
      q.entry.tag.status = $urandom_range(1) != 0 ? KrlSmpStCoord : KrlSmpStSlot;
      q.entry.texels = krl_smp_texel_map_t'({$urandom(), $urandom()});
    end else begin
      q.entry.tag.status = KrlSmpStOk;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if ($urandom_range(1) != 0) begin
          q.lines[bank] = pick_line(bank, size, alloc[bank]);
          if (q.lines[bank] != null) used.push_back(bank);
        end
      end
      for (int unsigned d = 0; d < NumBanks; d++) order.push_back(d);
      order.shuffle();
      for (int unsigned t = 0; t < QuadTexels; t++) begin
        q.entry.texels.data_bank[t] = BankW'(order[t]);
        q.entry.texels.entry[t] = EntryW'($urandom_range((16 >> size) - 1));
        if (used.size() == 0 || $urandom_range(99) < border_percent) begin
          q.entry.texels.border[t]   = 1'b1;
          q.entry.texels.tag_bank[t] = BankW'($urandom());
        end else begin
          q.entry.texels.tag_bank[t] = BankW'(used[$urandom_range(used.size()-1)]);
        end
      end
      // Two texels of a quad can be one texel after wrapping
      if ($urandom_range(99) < 10) begin
        int unsigned a;
        int unsigned b;
        a = $urandom_range(QuadTexels - 1);
        b = (a + 1 + $urandom_range(QuadTexels - 2)) % QuadTexels;
        q.entry.texels.border[b] = q.entry.texels.border[a];
        q.entry.texels.tag_bank[b] = q.entry.texels.tag_bank[a];
        q.entry.texels.data_bank[b] = q.entry.texels.data_bank[a];
        q.entry.texels.entry[b] = q.entry.texels.entry[a];
      end
      // A tag bank holds a line only if a texel reads it
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        bit read;
        read = 1'b0;
        for (int unsigned t = 0; t < QuadTexels; t++) begin
          read |= !q.entry.texels.border[t] && int'(q.entry.texels.tag_bank[t]) == bank;
        end
        if (q.lines[bank] == null || !read) begin
          q.lines[bank] = null;
          continue;
        end
        q.entry.line_valid[bank] = 1'b1;
        q.entry.line[bank] = LineW'(q.lines[bank].line);
        // A new allocation is a new object, so quads already sent keep the old contents
        if (alloc[bank]) begin
          Line l;
          l = new();
          l.line = q.lines[bank].line;
          l.refs = 0;
          lines[l.line] = l;
          q.lines[bank] = l;
          l.addr = {$urandom(), $urandom()} & ((64'd1 << LineAddrW) - 1);
          l.size = size;
          l.pending = 1'b1;
          l.present = 1'b0;
          l.error = 1'b0;
          l.beats = 0;
          l.due_cycle = cycle + 1 + longint'($urandom_range(lat_max));
          filling.push_back(l);
          fill_push[bank] = 1'b1;
          fill_req[bank].line = LineW'(l.line);
          fill_req[bank].addr = LineAddrW'(l.addr);
          fill_req[bank].texel_size = krl_smp_texel_e'(size);
        end
        q.lines[bank].refs++;
      end
    end

    q.push_cycle  = cycle;
    q.all_present = out_queue.size() == 0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (q.entry.line_valid[bank]) q.all_present &= q.lines[bank].present;
    end
    out_queue.push_back(q);
    if (q.entry.line_valid != '0) release_queue.push_back(q);
    entry_push = 1'b1;
    entry = q.entry;
    pushed++;
  endfunction

  // Filter: a response slot comes back when the response side takes a sample
  function automatic void drive_credit();
    credit = 1'b0;
    if (responses_held != 0 && $urandom_range(99) < credit_percent) begin
      credit = 1'b1;
      responses_held--;
    end
  endfunction

  event stepped;

  function automatic void step_work();
    cycle++;
    if (release_now) begin
      rst_n = 1'b1;
      release_now = 1'b0;
    end
    if (!rst_n) begin
      if (reset_edges != 0 && (out_valid || release_valid != '0)) fail("output active in reset");
      idle_inputs();
      return;
    end
    check_out();
    check_release();
    drive_fill();
    drive_quad();
    // Coverage of the FIFO's refill path, seen in the state the coming edge acts on
    if (entry_push && dut.staged_valid_q && dut.ram_count_q == '0 && dut.head_load) begin
      refill_pushes++;
    end
    drive_credit();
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

  task automatic set_knobs(int unsigned push, int unsigned hit, int unsigned border,
                           int unsigned err, int unsigned last, int unsigned cred,
                           int unsigned fill, int unsigned lat);
    push_percent = push;
    hit_percent = hit;
    border_percent = border;
    error_percent = err;
    last_percent = last;
    credit_percent = cred;
    fill_percent = fill;
    lat_max = lat;
  endtask

  task automatic drain();
    int unsigned count;
    int unsigned saved;
    saved = push_percent;
    push_percent = 0;
    fill_percent = 100;
    credit_percent = 100;
    count = 0;
    while (!model_idle()) begin
      step();
      count++;
      if (count > DrainLimit) begin
        fail($sformatf("drain timed out with %0d quads queued", out_queue.size()));
        $fatal(1, "data testbench hung");
      end
    end
    run(4);
    for (int unsigned line = 0; line < NumLines; line++) begin
      if (lines[line].refs != 0)
        fail($sformatf("line %0d keeps %0d references", line, lines[line].refs));
    end
    push_percent = saved;
  endtask

  task automatic test_random(string name, int unsigned cycles, int unsigned push, int unsigned hit,
                             int unsigned border, int unsigned err, int unsigned last,
                             int unsigned cred, int unsigned fill, int unsigned lat);
    longint start;
    int unsigned base;
    traffic = 1'b1;
    set_knobs(push, hit, border, err, last, cred, fill, lat);
    start = cycle;
    base  = sent;
    run(cycles);
    $display("random %s: %0d quads in %0d cycles", name, sent - base, cycle - start);
    drain();
  endtask

  // Lines present and credits back at once: one quad per clock
  task automatic test_throughput();
    longint start;
    int unsigned base;
    real rate;
    real floor;
    traffic = 1'b1;
    set_knobs(100, 100, 0, 0, 20, 100, 100, 0);
    run(300);
    start = cycle;
    base  = sent;
    run(2000);
    rate  = real'(sent - base) / real'(cycle - start);
    // A credit is away for three clocks, so fewer than four response slots stall a little
    floor = RspDepth >= 4 ? 0.99 : 0.9;
    $display("throughput: %0.3f quads per clock", rate);
    if (rate < floor) fail($sformatf("quad rate %0.3f below %0.2f", rate, floor));
    drain();
  endtask

  // One quad at a time into an empty FIFO, with its lines present
  task automatic test_latency();
    traffic = 1'b1;
    set_knobs(0, 100, 0, 0, 50, 100, 100, 0);
    latency_max_seen = 0;
    latency_min_seen = 1000;
    for (int unsigned i = 0; i < 50; i++) begin
      push_percent = 100;
      step();
      push_percent = 0;
      run(8);
    end
    drain();
    $display("latency: entry push to texels %0d to %0d clocks", latency_min_seen, latency_max_seen);
    if (latency_max_seen > LatencyMax) fail("latency above its figure");
  endtask

  task automatic apply_reset(int unsigned cycles);
    #2;
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) step();
    dropped += out_queue.size();
    model_reset();
    release_now = 1'b1;
  endtask

  task automatic test_reset();
    traffic = 1'b1;
    set_knobs(70, 60, 10, 10, 30, 60, 60, 30);
    run(500);
    apply_reset(3);
    push_percent = 100;
    step();
    if (!entry_push) fail("no quad pushed in the first cycle after reset");
    push_percent = 70;
    run(500);
    drain();
  endtask

  initial begin
    errors = 0;
    pushed = 0;
    sent = 0;
    refill_pushes = 0;
    burst_len = 0;
    fetch_errors = 0;
    dropped = 0;
    cycle = 0;
    traffic = 1'b0;
    set_knobs(0, 0, 0, 0, 0, 0, 0, 0);
    release_now = 1'b0;
    idle_inputs();
    model_reset();
    reset_edges = 0;

    #1;
    rst_n   = 1'b0;
    started = 1'b1;
    run(3);
    release_now = 1'b1;
    step();

    $display("quad_depth %0d, rsp_depth %0d", QuadDepth, RspDepth);
    test_latency();
    test_random("mixed", 20000, 60, 70, 10, 5, 30, 50, 70, 40);
    test_random("slow fills", 20000, 90, 50, 10, 5, 30, 80, 30, 200);
    test_random("few credits", 20000, 90, 90, 10, 5, 60, 10, 90, 10);
    test_random("errors", 10000, 60, 60, 20, 40, 30, 70, 70, 40);
    burst_len = 13;
    test_random("bursts", 20000, 90, 95, 10, 5, 30, 90, 90, 8);
    burst_len = 0;
    test_throughput();
    test_reset();

    $display("quads pushed %0d, sent %0d (%0d with a fetch error), dropped at reset %0d", pushed,
             sent, fetch_errors, dropped);
    $display("pushes while the last queued quad moves to the head: %0d", refill_pushes);
    if (fetch_errors == 0) fail("no quad with a fetch error");
    if (refill_pushes == 0) fail("no push met the last queued quad moving to the head");
    if (sent + dropped != pushed) fail("quads pushed and sent do not match");
    if (errors != 0) begin
      $display("FAIL");
      $fatal(1, "data testbench failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
