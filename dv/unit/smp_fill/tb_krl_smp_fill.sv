// Line fill unit testbench, standing in for the tags, the AXI memory and the data banks
module tb_krl_smp_fill
  import krl_pkg::*;
  import krl_smp_pkg::*;
#(
    parameter int unsigned MaxReads   = KrlSmpCfgDefault.max_reads,
    parameter int unsigned NumReadIds = KrlSmpCfgDefault.num_read_ids
);

  function automatic krl_smp_cfg_t with_reads(krl_smp_cfg_t base, int unsigned reads,
                                              int unsigned ids);
    krl_smp_cfg_t cfg;
    cfg = base;
    cfg.max_reads = reads;
    cfg.num_read_ids = ids;
    return cfg;
  endfunction

  localparam krl_smp_cfg_t Cfg = with_reads(KrlSmpCfgDefault, MaxReads, NumReadIds);
  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned BankLines = NumLines / NumBanks;
  localparam int unsigned ReadIdW = smp_read_id_w(Cfg);
  localparam int unsigned AddrBits = Cfg.addr_w;
  localparam int unsigned LineAddrBits = AddrBits - LineBytesW;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned HalfBytes = BankHalfW / 8;
  localparam int unsigned WriteLatencyMax = 3;
  localparam int unsigned FairnessMax = NumBanks + 1;
  localparam longint IssueDelayMax = 4;
  localparam int unsigned DrainLimit = 20000;
  localparam logic [AxiRespW-1:0] RespOkay = 2'b00;
  localparam logic [AxiRespW-1:0] RespExokay = 2'b01;

  class Line;
    int unsigned     line;
    int unsigned     bank;
    int unsigned     id;
    longint unsigned addr;
    int unsigned     size;
    bit              issued;
    bit              error;
    int unsigned     beats;
    bit              finished;
    longint          due_cycle;
    longint          seq;
    longint          head_cycle;
    int unsigned     passed_over;
  endclass

  class Beat;
    Line         owner;
    int unsigned half;
    longint      cycle;
  endclass

  typedef struct {
    int unsigned line;
    longint      cycle;
  } line_return_t;

  logic                                             clk;
  logic                                             rst_n = 1'b1;
  logic              [ NumBanks-1:0]                fill_push;
  krl_smp_fill_req_t [ NumBanks-1:0]                fill_req;
  logic              [ NumBanks-1:0]                fill_full;
  logic                                             arvalid;
  logic                                             arready;
  logic              [  ReadIdW-1:0]                arid;
  logic              [ AddrBits-1:0]                araddr;
  logic              [  AxiLenW-1:0]                arlen;
  logic              [ AxiSizeW-1:0]                arsize;
  logic              [AxiBurstW-1:0]                arburst;
  logic                                             arlock;
  logic              [AxiCacheW-1:0]                arcache;
  logic              [ AxiProtW-1:0]                arprot;
  logic              [  AxiQosW-1:0]                arqos;
  logic                                             rvalid;
  logic                                             rready;
  logic              [  ReadIdW-1:0]                rid;
  logic              [ AxiDataW-1:0]                rdata;
  logic              [ AxiRespW-1:0]                rresp;
  logic                                             rlast;
  logic                                             wr_en;
  logic              [    LineW-1:0]                wr_line;
  logic                                             wr_half;
  logic              [ NumBanks-1:0][BankHalfW-1:0] wr_data;
  logic                                             done;
  logic              [    LineW-1:0]                done_line;
  logic                                             done_error;

  krl_smp_fill #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fill_push_i (fill_push),
      .fill_req_i  (fill_req),
      .fill_full_o (fill_full),
      .arvalid_o   (arvalid),
      .arready_i   (arready),
      .arid_o      (arid),
      .araddr_o    (araddr),
      .arlen_o     (arlen),
      .arsize_o    (arsize),
      .arburst_o   (arburst),
      .arlock_o    (arlock),
      .arcache_o   (arcache),
      .arprot_o    (arprot),
      .arqos_o     (arqos),
      .rvalid_i    (rvalid),
      .rready_o    (rready),
      .rid_i       (rid),
      .rdata_i     (rdata),
      .rresp_i     (rresp),
      .rlast_i     (rlast),
      .wr_en_o     (wr_en),
      .wr_line_o   (wr_line),
      .wr_half_o   (wr_half),
      .wr_data_o   (wr_data),
      .done_o      (done),
      .done_line_o (done_line),
      .done_error_o(done_error)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Outputs are checked in reset once a clock edge has seen it
  int unsigned reset_edges;

  always @(posedge clk) begin
    if (!rst_n) reset_edges <= reset_edges + 1;
    else reset_edges <= 0;
  end

  // Tags side: free lines per bank, lines in use, queued requests in push order
  int unsigned pool[NumBanks][$];
  Line owner[NumLines];
  Line bank_queue[NumBanks][$];
  line_return_t returns[$];

  // Memory side: accepted reads per ID in AR order, and the beat on the R channel
  Line id_queue[NumReadIds][$];
  Line r_line;
  int unsigned r_half;
  logic [AxiRespW-1:0] r_resp;
  Beat beats[$];

  // Traffic knobs
  bit traffic;
  int unsigned push_percent;
  int unsigned arready_percent;
  int unsigned rvalid_percent;
  int unsigned error_percent;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned gap_max;
  int unsigned return_max;
  int unsigned id_mask;
  int unsigned size_pick;
  logic [NumBanks-1:0] push_banks;

  // Observation
  longint cycle;
  longint reset_cycle;
  bit release_now;
  bit started = 1'b0;
  int unsigned errors;
  int unsigned pushes;
  int unsigned reads;
  int unsigned lines_done;
  int unsigned dropped;
  int unsigned outstanding;
  int unsigned outstanding_max;
  int unsigned interleaved;
  int unsigned overtaken;
  int unsigned error_lines;
  int unsigned size_done[3];
  bit prev_arvalid;
  bit prev_arready;
  logic [ReadIdW+AddrBits+AxiLenW+AxiSizeW+AxiBurstW+1+AxiCacheW+AxiProtW+AxiQosW-1:0] prev_ar;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Memory contents, one byte per address
  function automatic logic [7:0] mem_byte(longint unsigned byte_addr);
    longint unsigned x;
    x = (byte_addr + 64'h1234_5678) * 64'h9E37_79B9_7F4A_7C15;
    return x[47:40] ^ x[23:16];
  endfunction

  // A half row of every data bank, from the texel layout of a line: texel (tx, ty) of a tile of
  // 2^tw by 2^th texels goes to bank {ty[0], tx[0]}, entry (ty >> 1) * 2^tw / 2 + (tx >> 1), at
  // byte entry * s of the bank's 16-byte row, and the row's low 8 bytes come with beat 0.
  function automatic logic [NumBanks-1:0][BankHalfW-1:0] expected_half(Line l, int unsigned half);
    logic [NumBanks-1:0][BankHalfW-1:0] data;
    logic [NumBanks-1:0][HalfBytes-1:0] covered;
    int unsigned s;
    int unsigned tw;
    int unsigned th;
    data = '0;
    covered = '0;
    s = 1 << l.size;
    tw = s == 4 ? 2 : 3;
    th = s == 1 ? 3 : 2;
    for (int unsigned ty = 0; ty < (1 << th); ty++) begin
      for (int unsigned tx = 0; tx < (1 << tw); tx++) begin
        int unsigned bank;
        int unsigned entry;
        bank  = (ty % 2) * 2 + (tx % 2);
        entry = (ty / 2) * ((1 << tw) / 2) + tx / 2;
        for (int unsigned m = 0; m < s; m++) begin
          int unsigned row_byte;
          int unsigned line_byte;
          row_byte  = entry * s + m;
          line_byte = s * (ty * (1 << tw) + tx) + m;
          if (row_byte / HalfBytes == half) begin
            data[bank][(row_byte%HalfBytes)*8+:8] = mem_byte(l.addr * LineBytes + 64'(line_byte));
            covered[bank][row_byte%HalfBytes] = 1'b1;
          end
        end
      end
    end
    if (covered != '1) fail($sformatf("model leaves bytes of half %0d unwritten", half));
    return data;
  endfunction

  function automatic void model_reset();
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      pool[bank].delete();
      bank_queue[bank].delete();
      for (int unsigned i = 0; i < BankLines; i++) pool[bank].push_back(bank * BankLines + i);
    end
    for (int unsigned line = 0; line < NumLines; line++) owner[line] = null;
    for (int unsigned id = 0; id < NumReadIds; id++) id_queue[id].delete();
    returns.delete();
    beats.delete();
    r_line = null;
    outstanding = 0;
    prev_arvalid = 1'b0;
    prev_arready = 1'b0;
  endfunction

  function automatic bit model_idle();
    bit idle;
    idle = returns.size() == 0 && beats.size() == 0 && r_line == null;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      idle &= pool[bank].size() == BankLines;
    end
    return idle;
  endfunction

  function automatic int unsigned lines_in_use();
    int unsigned count;
    count = 0;
    for (int unsigned line = 0; line < NumLines; line++) count += owner[line] != null;
    return count;
  endfunction

  function automatic void idle_inputs();
    fill_push = '0;
    fill_req  = '0;
    arready   = 1'b0;
    rvalid    = 1'b0;
    rid       = '0;
    rdata     = '0;
    rresp     = '0;
    rlast     = 1'b0;
  endfunction

  // Bank writes and line done
  function automatic void check_writes();
    Beat b;
    if (done && !(wr_en && wr_half)) fail("done without the last beat's write");
    if (!wr_en) return;
    if (beats.size() == 0) begin
      fail("bank write with no beat accepted");
      return;
    end
    b = beats.pop_front();
    if (cycle - b.cycle > longint'(WriteLatencyMax)) fail("bank write later than expected");
    if (int'(wr_line) != b.owner.line) begin
      fail($sformatf("beat of line %0d written to line %0d", b.owner.line, wr_line));
    end
    if (int'(wr_half) != b.half) begin
      fail($sformatf("beat %0d of line %0d written as half %0d", b.half, b.owner.line, wr_half));
    end
    if (wr_data !== expected_half(b.owner, b.half)) begin
      fail($sformatf(
           "line %0d (%0d-byte texels) half %0d written with wrong data",
           b.owner.line,
           1 << b.owner.size,
           b.half
           ));
    end
    if (b.half == 0) begin
      if (done) fail($sformatf("line %0d done at its first beat", b.owner.line));
      return;
    end
    if (!done) begin
      fail($sformatf("line %0d not done at its last beat", b.owner.line));
      return;
    end
    if (int'(done_line) != b.owner.line) begin
      fail($sformatf("line %0d done as line %0d", b.owner.line, done_line));
    end
    if (done_error !== b.owner.error) begin
      fail($sformatf(
           "line %0d done with error %0b, expected %0b", b.owner.line, done_error, b.owner.error));
    end
    lines_done++;
    b.owner.finished = 1'b1;
    size_done[b.owner.size]++;
    error_lines += b.owner.error;
    returns.push_back('{line: b.owner.line,
                      cycle: cycle + 1 + longint'($urandom_range(return_max))});
  endfunction

  // Read address channel
  function automatic void accept_ar();
    Line l;
    int bank;
    int unsigned latency;
    arready = traffic && $urandom_range(99) < arready_percent;
    if (prev_arvalid && !prev_arready) begin
      if (!arvalid) fail("ARVALID withdrawn before ARREADY");
      else if ({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos} !== prev_ar)
        fail("AR changed before ARREADY");
    end
    prev_arvalid = arvalid;
    prev_arready = arready;
    prev_ar = {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos};
    if (!arvalid) return;
    if (arlen !== LineArLen || arsize !== LineArSize || arburst !== AxiBurstIncr ||
        arlock !== 1'b0 || arcache !== AxiCacheNormal || arprot !== '0 || arqos !== '0) begin
      fail("AR fields other than one 2-beat INCR burst of 32-byte beats");
    end
    if (araddr[LineBytesW-1:0] !== '0) fail($sformatf("ARADDR %0h not line aligned", araddr));
    if (!arready) return;

    // The read must be the oldest waiting line of its bank
    bank = -1;
    for (int unsigned q = 0; q < NumBanks; q++) begin
      if (bank_queue[q].size() != 0 && bank_queue[q][0].addr == 64'(araddr) >> LineBytesW) bank = q;
    end
    if (bank < 0) begin
      fail($sformatf("read of %0h, which no bank queue holds at its head", araddr));
      return;
    end
    l = bank_queue[bank].pop_front();
    if (int'(arid) != l.id) fail($sformatf("line %0d read with ARID %0d", l.line, arid));
    for (int unsigned q = 0; q < NumBanks; q++) begin
      if (q != bank && bank_queue[q].size() != 0 && bank_queue[q][0].head_cycle < cycle) begin
        bank_queue[q][0].passed_over++;
        if (bank_queue[q][0].passed_over > FairnessMax) begin
          fail($sformatf("bank %0d passed over %0d times", q, bank_queue[q][0].passed_over));
        end
      end
    end
    if (bank_queue[bank].size() != 0) bank_queue[bank][0].head_cycle = cycle;
    l.issued = 1'b1;
    l.seq = longint'(reads);
    latency = $urandom_range(lat_max - lat_min) + lat_min;
    l.due_cycle = cycle + 1 + longint'(latency);
    id_queue[l.id].push_back(l);
    reads++;
    outstanding++;
  endfunction

  // Read data channel: the oldest read of each ID may send, and IDs interleave beat by beat
  function automatic void drive_r();
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    if (r_line == null && traffic && $urandom_range(99) < rvalid_percent) begin
      int unsigned candidates[$];
      for (int unsigned id = 0; id < NumReadIds; id++) begin
        if (id_queue[id].size() != 0 && id_queue[id][0].due_cycle <= cycle)
          candidates.push_back(id);
      end
      if (candidates.size() != 0) begin
        int unsigned id;
        id = candidates[$urandom_range(candidates.size()-1)];
        r_line = id_queue[id][0];
        r_half = r_line.beats;
        if ($urandom_range(99) < error_percent)
          r_resp = $urandom_range(1) != 0 ? AxiRespSlverr : AxiRespDecerr;
        else r_resp = $urandom_range(9) == 0 ? RespExokay : RespOkay;
        if (r_half == 0) begin
          for (int unsigned other = 0; other < NumReadIds; other++) begin
            if (other != id && id_queue[other].size() != 0 && id_queue[other][0].beats == 1) begin
              interleaved++;
              break;
            end
          end
        end
      end
    end
    if (r_line == null) return;

    rvalid = 1'b1;
    rid = ReadIdW'(r_line.id);
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      rdata[i*8+:8] = mem_byte(r_line.addr * LineBytes + 64'(r_half * BeatBytes + i));
    end
    rresp = r_resp;
    rlast = r_half == 1;
    if (!rready) return;

    begin
      Beat b;
      b = new();
      b.owner = r_line;
      b.half = r_half;
      b.cycle = cycle;
      beats.push_back(b);
    end
    r_line.error |= r_resp[1];
    r_line.beats++;
    if (r_half == 0) begin
      r_line.due_cycle = cycle + 1 + longint'($urandom_range(gap_max));
    end else begin
      void'(id_queue[r_line.id].pop_front());
      outstanding--;
      for (int unsigned id = 0; id < NumReadIds; id++) begin
        if (id_queue[id].size() != 0 && id_queue[id][0].seq < r_line.seq) begin
          overtaken++;
          break;
        end
      end
    end
    r_line = null;
  endfunction

  // Line requests, one per bank and clock while the bank's queue has room
  function automatic void drive_pushes();
    fill_push = '0;
    fill_req  = '0;
    if (!traffic) return;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      int unsigned candidates[$];
      int unsigned pick;
      Line l;
      bit unique_addr;
      if (!push_banks[bank] || fill_full[bank] || $urandom_range(99) >= push_percent) continue;
      foreach (pool[bank][i]) if ((pool[bank][i] & id_mask) == 0) candidates.push_back(i);
      if (candidates.size() == 0) continue;
      pick = candidates[$urandom_range(candidates.size()-1)];
      l = new();
      l.line = pool[bank][pick];
      pool[bank].delete(pick);
      l.bank = bank;
      l.id   = l.line % NumReadIds;
      l.size = size_pick < 3 ? size_pick : $urandom_range(2);
      // Addresses of lines in use are distinct, so a read names its line
      do begin
        l.addr = {$urandom(), $urandom()};
        l.addr = l.addr & ((64'd1 << LineAddrBits) - 1);
        unique_addr = 1'b1;
        foreach (owner[i]) if (owner[i] != null && owner[i].addr == l.addr) unique_addr = 1'b0;
      end while (!unique_addr);
      l.issued = 1'b0;
      l.error = 1'b0;
      l.beats = 0;
      l.finished = 1'b0;
      l.passed_over = 0;
      l.head_cycle = cycle;
      owner[l.line] = l;
      bank_queue[bank].push_back(l);
      fill_push[bank] = 1'b1;
      fill_req[bank].line = LineW'(l.line);
      fill_req[bank].addr = LineAddrW'(l.addr);
      fill_req[bank].texel_size = krl_smp_texel_e'(l.size);
      pushes++;
    end
  endfunction

  // Lines come back free a few clocks after they are done
  function automatic void return_lines();
    for (int i = returns.size() - 1; i >= 0; i--) begin
      if (returns[i].cycle <= cycle) begin
        int unsigned line;
        line = returns[i].line;
        pool[line/BankLines].push_back(line);
        owner[line] = null;
        returns.delete(i);
      end
    end
  endfunction

  // One clock of testbench activity. Inputs are driven and outputs checked on the falling edge,
  // so a handshake seen here completes on the next rising edge.
  event stepped;

  function automatic void step_work();
    cycle++;
    if (release_now) begin
      rst_n = 1'b1;
      release_now = 1'b0;
      reset_cycle = cycle;
    end
    if (!rst_n) begin
      if (reset_edges != 0 && (arvalid || rready || wr_en || done)) fail("output active in reset");
      idle_inputs();
      return;
    end

    if (rready !== (cycle != reset_cycle)) begin
      fail($sformatf("RREADY %0b in cycle %0d after reset", rready, cycle - reset_cycle));
    end
    check_writes();
    accept_ar();
    drive_r();
    if (outstanding > outstanding_max) outstanding_max = outstanding;
    if (outstanding > MaxReads) fail($sformatf("%0d reads outstanding", outstanding));
    drive_pushes();
    return_lines();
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

  task automatic set_knobs(int unsigned push, int unsigned ar, int unsigned r, int unsigned err,
                           int unsigned lo, int unsigned hi, int unsigned gap, int unsigned ret);
    push_percent = push;
    arready_percent = ar;
    rvalid_percent = r;
    error_percent = err;
    lat_min = lo;
    lat_max = hi;
    gap_max = gap;
    return_max = ret;
  endtask

  // Requests stop, and the memory answers everything
  task automatic drain();
    int unsigned saved;
    int unsigned count;
    saved = push_percent;
    push_percent = 0;
    arready_percent = 100;
    rvalid_percent = 100;
    count = 0;
    while (!model_idle()) begin
      step();
      count++;
      if (count > DrainLimit) begin
        fail($sformatf("drain timed out with %0d lines in use", lines_in_use()));
        $fatal(1, "fill testbench hung");
      end
    end
    run(4);
    if (arvalid || wr_en || done) fail("activity after the drain");
    push_percent = saved;
  endtask

  task automatic apply_reset(int unsigned cycles);
    #2;
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) step();
    foreach (owner[i]) dropped += owner[i] != null && !owner[i].finished;
    model_reset();
    release_now = 1'b1;
  endtask

  // Every texel size in every bank, one line at a time
  task automatic test_directed();
    traffic = 1'b1;
    set_knobs(0, 100, 100, 0, 1, 1, 0, 0);
    for (int unsigned size = 0; size < 3; size++) begin
      size_pick = size;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        push_percent = 100;
        push_banks   = NumBanks'(1 << bank);
        step();
        push_percent = 0;
        push_banks   = '1;
        drain();
      end
    end
    size_pick = 3;
  endtask

  // Random traffic in one setting
  task automatic test_random(string name, int unsigned cycles, int unsigned push, int unsigned ar,
                             int unsigned r, int unsigned err, int unsigned lo, int unsigned hi,
                             int unsigned gap, int unsigned mask);
    longint start;
    int unsigned base;
    int unsigned max_before;
    traffic = 1'b1;
    id_mask = mask;
    set_knobs(push, ar, r, err, lo, hi, gap, 4);
    start = cycle;
    base = reads;
    max_before = outstanding_max;
    outstanding_max = 0;
    run(cycles);
    $display("random %s: %0d reads in %0d cycles, %0d outstanding at most", name, reads - base,
             cycle - start, outstanding_max);
    drain();
    if (outstanding_max < max_before) outstanding_max = max_before;
    id_mask = 0;
  endtask

  // Slow memory and requests on every bank: reads go out one per clock up to the limit
  task automatic test_limit();
    longint start;
    longint reached;
    int unsigned base;
    traffic = 1'b1;
    id_mask = 0;
    set_knobs(100, 100, 100, 0, 200, 200, 0, 0);
    outstanding_max = 0;
    start = cycle;
    base = reads;
    reached = 0;
    for (int unsigned i = 0; i < 600; i++) begin
      step();
      if (reached == 0 && reads - base == MaxReads) reached = cycle - start;
    end
    $display("limit: %0d reads outstanding at most, limit %0d, reached after %0d clocks",
             outstanding_max, MaxReads, reached);
    if (outstanding_max != MaxReads) fail("read limit not reached under slow memory");
    if (reached == 0 || reached > longint'(MaxReads) + IssueDelayMax) begin
      fail("reads not issued at one per clock");
    end
    drain();
  endtask

  // AR rate with every bank busy, read latency at the low end of its range
  task automatic test_throughput();
    longint start;
    int unsigned base;
    real rate;
    real expected;
    traffic = 1'b1;
    id_mask = 0;
    set_knobs(100, 100, 100, 0, 50, 50, 0, 0);
    run(200);
    start = cycle;
    base  = reads;
    run(2000);
    rate = real'(reads - base) / real'(cycle - start);
    // Two beats a read on R, and by Little's law MaxReads reads over about 55 clocks each
    expected = real'(MaxReads) / 60.0;
    if (expected > 0.475) expected = 0.475;
    $display("throughput: %0.3f reads per clock (floor %0.3f)", rate, expected);
    if (rate < expected) fail($sformatf("AR rate %0.3f below %0.3f", rate, expected));
    drain();
  endtask

  // Reset in the middle of traffic, then requests in the first cycle after it
  task automatic test_reset();
    traffic = 1'b1;
    id_mask = 0;
    set_knobs(60, 70, 70, 10, 1, 30, 5, 4);
    run(500);
    apply_reset(3);
    set_knobs(100, 100, 100, 10, 1, 30, 5, 4);
    step();
    if (fill_push != '1) fail("no request driven in the first cycle after reset");
    push_percent = 0;
    drain();
    set_knobs(60, 70, 70, 10, 1, 30, 5, 4);
    run(500);
    drain();
  endtask

  initial begin
    errors = 0;
    pushes = 0;
    reads = 0;
    lines_done = 0;
    dropped = 0;
    interleaved = 0;
    overtaken = 0;
    error_lines = 0;
    size_done = '{0, 0, 0};
    outstanding_max = 0;
    cycle = 0;
    reset_cycle = 0;
    traffic = 1'b0;
    size_pick = 3;
    id_mask = 0;
    push_banks = '1;
    set_knobs(0, 0, 0, 0, 1, 1, 0, 0);
    release_now = 1'b0;
    idle_inputs();
    model_reset();
    reset_edges = 0;

    // A falling edge of the reset, so that the flops start from it and not from their initial state
    #1;
    rst_n   = 1'b0;
    started = 1'b1;
    run(3);
    release_now = 1'b1;
    step();

    $display("max_reads %0d, %0d read IDs", MaxReads, NumReadIds);
    test_directed();
    test_random("busy", 20000, 60, 80, 80, 5, 1, 10, 3, 0);
    test_random("reordered", 20000, 40, 90, 70, 5, 1, 100, 20, 0);
    test_random("one ID", 10000, 80, 70, 90, 5, 1, 40, 10, NumReadIds - 1);
    test_random("stalls", 10000, 100, 30, 40, 10, 1, 20, 5, 0);
    test_random("errors", 10000, 50, 90, 90, 50, 1, 60, 10, 0);
    test_random("spec latency", 20000, 30, 100, 95, 2, 50, 200, 2, 0);
    test_limit();
    test_throughput();
    test_reset();

    $display("pushes %0d, reads %0d, lines done %0d (%0d with error; %0d, %0d, %0d by texel size)",
             pushes, reads, lines_done, error_lines, size_done[0], size_done[1], size_done[2]);
    $display("dropped at reset %0d, interleaved beats %0d, reads overtaken %0d, errors %0d",
             dropped, interleaved, overtaken, errors);
    if (interleaved == 0) fail("no beats interleaved");
    if (overtaken == 0) fail("no read overtaken by a later one");
    if (error_lines == 0) fail("no line done with an error");
    if (lines_done + dropped != pushes) fail("lines pushed and done do not match");
    if (errors != 0) begin
      $display("FAIL");
      $fatal(1, "fill testbench failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
