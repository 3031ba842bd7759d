// Unit testbench of the attribute fetch
//
// An intake model requests random free tags at most every second cycle, reads
// each record back after its done and frees the tag for reuse. Expected AR
// order, done tags and errors come from our own model of the AXI ID ordering,
// and record data from the memory hash.
module krl_attr_fetch_tb;
  import krl_pkg::*;
  import krl_attr_fetch_tb_pkg::*;

  localparam krl_cfg_t Cfg = KrlCfgDefault;
  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned NumIds = Cfg.num_attr_ids;
  localparam int unsigned TagW = tag_w(Cfg);
  localparam int unsigned IdW = attr_id_w(Cfg);
  localparam int unsigned LineW = AddrW - RecordAlignW;
  localparam int unsigned DrainTimeout = 20000;
  localparam int unsigned DoneLatency = 1;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned NumPhases = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // DUT ports
  logic                        req_valid;
  logic        [     TagW-1:0] req_tag;
  logic        [    AddrW-1:0] req_addr;
  logic                        done_valid;
  logic        [     TagW-1:0] done_tag;
  logic                        done_err;
  logic                        rd_valid;
  logic        [     TagW-1:0] rd_tag;
  krl_record_t                 rd_data;
  logic                        arvalid;
  logic                        arready;
  logic        [      IdW-1:0] arid;
  logic        [    AddrW-1:0] araddr;
  logic        [  AxiLenW-1:0] arlen;
  logic        [ AxiSizeW-1:0] arsize;
  logic        [AxiBurstW-1:0] arburst;
  logic                        arlock;
  logic        [AxiCacheW-1:0] arcache;
  logic        [ AxiProtW-1:0] arprot;
  logic        [  AxiQosW-1:0] arqos;
  logic                        rvalid;
  logic                        rready;
  logic        [      IdW-1:0] rid;
  logic        [ AxiDataW-1:0] rdata;
  logic        [ AxiRespW-1:0] rresp;
  logic                        rlast;

  phase_cfg_t                  cfg;
  int unsigned                 interleaved;
  int unsigned                 errors_beat0;
  int unsigned                 errors_beat1;
  int unsigned                 ar_stalls;

  krl_attr_fetch #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid),
      .req_tag_i   (req_tag),
      .req_addr_i  (req_addr),
      .done_valid_o(done_valid),
      .done_tag_o  (done_tag),
      .done_err_o  (done_err),
      .rd_valid_i  (rd_valid),
      .rd_tag_i    (rd_tag),
      .rd_data_o   (rd_data),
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
      .rlast_i     (rlast)
  );

  krl_axi_record_slave #(
      .IdW(IdW)
  ) u_slave (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cfg_i    (cfg),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast)
  );

  // Testbench state
  typedef enum {
    TagFree,
    TagFetching,
    TagDone
  } tag_state_e;

  typedef struct {
    int unsigned      tag;
    logic [AddrW-1:0] addr;
  } request_t;

  typedef struct {
    int unsigned     tag;
    bit              err;
    longint unsigned due;
  } event_t;

  tag_state_e                  tag_state            [NumTags];
  logic            [AddrW-1:0] tag_addr             [NumTags];
  request_t                    ar_expected          [      $];
  int unsigned                 id_tags              [ NumIds] [$];
  int unsigned                 id_beat              [ NumIds];
  bit                          id_err               [ NumIds];
  event_t                      done_expected        [      $];
  event_t                      read_schedule        [      $];
  event_t                      data_checks          [      $];
  event_t                      free_schedule        [      $];

  longint unsigned             now;
  longint unsigned             since_reset;
  bit                          release_request;
  bit                          prev_ar_stalled;
  logic            [  IdW-1:0] prev_arid;
  logic            [AddrW-1:0] prev_araddr;
  int unsigned                 requests_driven;
  int unsigned                 phase_requests;

  // Statistics
  int unsigned                 errors;
  int unsigned                 requests_seen;
  int unsigned                 dones_seen;
  int unsigned                 done_errors;
  int unsigned                 reads_checked;
  int unsigned                 dropped_by_reset;
  int unsigned                 outstanding;
  int unsigned                 max_queued;
  int unsigned                 max_queued_all;
  int unsigned                 tag_reuses;
  int unsigned                 reads_at_once;
  int unsigned                 rereads;
  int unsigned                 back_to_back_dones;
  int unsigned                 first_cycle_requests;
  bit                          prev_done;
  bit                          tag_used             [NumTags];

  function automatic krl_record_t expected_record(logic [AddrW-1:0] addr);
    krl_record_t record;
    for (int k = 0; k < 3; k++) begin
      record.uv[k][0] = mem_word(64'(addr), 2 * k);
      record.uv[k][1] = mem_word(64'(addr), 2 * k + 1);
      record.nrm[k]   = mem_word(64'(addr), 6 + k);
    end
    return record;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("%0d: %s", now, msg);
  endfunction

  function automatic int pick_free_tag();
    int unsigned free_tags[$];
    for (int t = 0; t < NumTags; t++) if (tag_state[t] == TagFree) free_tags.push_back(t);
    if (free_tags.size() == 0) return -1;
    return int'(free_tags[$urandom_range(free_tags.size()-1)]);
  endfunction

  function automatic logic [AddrW-1:0] random_line_addr();
    logic [LineW-1:0] line;
    line = LineW'({$urandom(), $urandom()});
    return {line, RecordAlignW'(0)};
  endfunction

  // Takes the tag for a request driven this edge
  function automatic void claim_tag(int unsigned tag, logic [AddrW-1:0] addr);
    if (tag_used[tag]) tag_reuses++;
    tag_used[tag]  = 1'b1;
    tag_state[tag] = TagFetching;
    tag_addr[tag]  = addr;
  endfunction

  // Pops the first entry of a schedule that is due
  function automatic bit take_due(ref event_t schedule[$], output event_t entry);
    foreach (schedule[i]) begin
      if (schedule[i].due <= now) begin
        entry = schedule[i];
        schedule.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_by_reset += outstanding;
      outstanding = 0;
      foreach (tag_state[t]) tag_state[t] = TagFree;
      ar_expected.delete();
      foreach (id_tags[i]) begin
        id_tags[i].delete();
        id_beat[i] = 0;
        id_err[i]  = 1'b0;
      end
      done_expected.delete();
      read_schedule.delete();
      data_checks.delete();
      free_schedule.delete();
      prev_ar_stalled = 1'b0;
      prev_done       = 1'b0;
      since_reset     = 0;
      req_valid <= 1'b0;
      req_tag   <= '0;
      req_addr  <= '0;
      rd_valid  <= 1'b0;
      rd_tag    <= '0;

      // Request held during reset so that it is sampled in the first cycle after
      if (release_request) begin
        int tag;
        logic [AddrW-1:0] addr;
        tag            = pick_free_tag();
        addr           = random_line_addr();
        tag_state[tag] = TagFetching;
        tag_addr[tag]  = addr;
        req_valid <= 1'b1;
        req_tag   <= TagW'(tag);
        req_addr  <= addr;
      end
    end else begin
      event_t entry;
      now++;

      // Requests sampled at this edge
      if (req_valid) begin
        request_t request;
        request.tag  = 32'(req_tag);
        request.addr = req_addr;
        ar_expected.push_back(request);
        requests_seen++;
        outstanding++;
        if (since_reset == 0) first_cycle_requests++;
        if (ar_expected.size() > max_queued) max_queued = ar_expected.size();
      end

      // RREADY from the second cycle after reset
      if (since_reset == 0 && (rready || arvalid)) fail("RREADY or ARVALID in the first cycle");
      if (since_reset != 0 && !rready) fail("RREADY low out of reset");

      // AR order, payload and stability
      if (prev_ar_stalled && (!arvalid || arid != prev_arid || araddr != prev_araddr)) begin
        fail("AR payload changed while stalled");
      end
      if (arvalid) begin
        if (ar_expected.size() == 0) begin
          fail("ARVALID with no request");
        end else begin
          request_t request;
          request = ar_expected[0];
          if (arid != IdW'(request.tag % NumIds) || araddr != request.addr) begin
            fail($sformatf(
                 "AR id %0d addr %h, expected tag %0d addr %h",
                 arid,
                 araddr,
                 request.tag,
                 request.addr
                 ));
          end
          if (arlen != AxiLenW'(1) || arsize != AxiSizeW'(5) || arburst != AxiBurstIncr ||
              arlock != 1'b0 || arcache != AxiCacheNormal || arprot != '0 || arqos != '0) begin
            fail("AR burst attributes");
          end
          if (arready) begin
            id_tags[arid].push_back(request.tag);
            void'(ar_expected.pop_front());
          end
        end
      end
      prev_ar_stalled = arvalid && !arready;
      if (prev_ar_stalled) ar_stalls++;
      prev_arid   = arid;
      prev_araddr = araddr;

      // R beats against the per-ID order
      if (rvalid && rready) begin
        if (id_tags[rid].size() == 0) begin
          fail($sformatf("R beat on ID %0d with nothing outstanding", rid));
        end else begin
          bit beat_err;
          beat_err = rresp == AxiRespSlverr || rresp == AxiRespDecerr;
          if (beat_err && id_beat[rid] == 0) errors_beat0++;
          if (beat_err && id_beat[rid] != 0) errors_beat1++;
          foreach (id_beat[other]) begin
            if (other != int'(rid) && id_beat[other] != 0) begin
              interleaved++;
              break;
            end
          end
          id_err[rid] = id_err[rid] || beat_err;
          if (rlast != (id_beat[rid] == RecordBeats - 1)) fail("RLAST not on the second beat");
          id_beat[rid]++;
          if (rlast) begin
            event_t done;
            done.tag = id_tags[rid].pop_front();
            done.err = id_err[rid];
            done.due = now + 64'(DoneLatency);
            done_expected.push_back(done);
            id_beat[rid] = 0;
            id_err[rid]  = 1'b0;
          end
        end
      end

      // Done, exactly once and at its cycle
      if (done_valid) begin
        dones_seen++;
        outstanding--;
        if (prev_done) back_to_back_dones++;
        if (done_expected.size() == 0 || done_expected[0].due != now) begin
          fail($sformatf("unexpected done for tag %0d", done_tag));
        end else begin
          event_t done;
          done = done_expected.pop_front();
          if (done_tag != TagW'(done.tag) || done_err != done.err) begin
            fail($sformatf(
                 "done tag %0d err %0d, expected tag %0d err %0d",
                 done_tag,
                 done_err,
                 done.tag,
                 done.err
                 ));
          end
          if (tag_state[done.tag] != TagFetching) fail("done for a tag not fetching");
          tag_state[done.tag] = TagDone;
          if (done.err) done_errors++;
          entry.tag = done.tag;
          entry.due = now + (($urandom_range(3) == 0) ? 64'd0 : 64'($urandom_range(30)));
          if (entry.due == now) reads_at_once++;
          read_schedule.push_back(entry);
        end
      end
      if (done_expected.size() != 0 && done_expected[0].due < now) begin
        fail($sformatf("missing done for tag %0d", done_expected[0].tag));
        void'(done_expected.pop_front());
      end
      prev_done = done_valid;

      // Record data one cycle after the read
      if (data_checks.size() != 0 && data_checks[0].due == now) begin
        krl_record_t expected;
        entry    = data_checks.pop_front();
        expected = expected_record(tag_addr[entry.tag]);
        reads_checked++;
        if (rd_data !== expected) begin
          fail($sformatf("tag %0d record %h, expected %h", entry.tag, rd_data, expected));
        end
      end

      // Read port
      rd_valid <= 1'b0;
      if (take_due(read_schedule, entry)) begin
        event_t next;
        rd_valid <= 1'b1;
        rd_tag   <= TagW'(entry.tag);
        next.tag = entry.tag;
        next.due = now + 64'(ReadLatency);
        data_checks.push_back(next);
        next.due = now + 64'(ReadLatency) + 64'($urandom_range(20));
        if ($urandom_range(4) == 0) begin
          rereads++;
          read_schedule.push_back(next);
        end else begin
          free_schedule.push_back(next);
        end
      end

      // Tag reuse
      while (take_due(free_schedule, entry)) tag_state[entry.tag] = TagFree;

      // Intake model, even cycles only
      req_valid <= 1'b0;
      since_reset++;
      if (since_reset % 2 == 0 && requests_driven < phase_requests && $urandom_range(
              99
          ) < cfg.req_percent) begin
        int tag;
        tag = pick_free_tag();
        if (tag >= 0) begin
          logic [AddrW-1:0] addr;
          addr = random_line_addr();
          claim_tag(tag, addr);
          requests_driven++;
          req_valid <= 1'b1;
          req_tag   <= TagW'(tag);
          req_addr  <= addr;
        end
      end
    end
  end

  function automatic bit idle();
    foreach (tag_state[t]) if (tag_state[t] != TagFree) return 1'b0;
    return ar_expected.size() == 0 && done_expected.size() == 0 && read_schedule.size() == 0 &&
        data_checks.size() == 0 && free_schedule.size() == 0 && !req_valid;
  endfunction

  task automatic reset_pulse(bit request_at_release);
    @(negedge clk);
    rst_n = 1'b0;
    release_request = request_at_release;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    release_request = 1'b0;
  endtask

  task automatic run_phase(phase_cfg_t phase);
    int unsigned waited;
    int unsigned seen_before;
    seen_before = requests_seen;
    max_queued = 0;
    cfg = phase;
    requests_driven = 0;
    phase_requests = phase.requests;
    for (int r = 0; r < phase.resets; r++) begin
      repeat ($urandom_range(1500, 300)) @(posedge clk);
      reset_pulse(1'b1);
    end
    waited = 0;
    while (!(requests_driven >= phase_requests && idle()) && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (!idle()) fail($sformatf("phase %s did not drain", phase.name));
    $display("phase %-12s %5d requests, queue max %3d, %0d cycles", phase.name,
             requests_seen - seen_before, max_queued, waited);
    if (max_queued > max_queued_all) max_queued_all = max_queued;
  endtask

  phase_cfg_t phases[NumPhases];

  initial begin
    // name, requests, req%, arready%, block%, block cycles, latency min, max, long%, R idle%, err%, resets
    phases[0] = '{"mixed", 4000, 80, 70, 0, 0, 1, 40, 10, 10, 5, 0};
    phases[1] = '{"long", 3000, 100, 90, 0, 0, 50, 200, 0, 5, 5, 0};
    phases[2] = '{"ar_blocked", 2000, 100, 60, 1, 400, 1, 20, 5, 10, 5, 0};
    phases[3] = '{"back2back", 3000, 100, 100, 0, 0, 1, 4, 0, 0, 0, 0};
    phases[4] = '{"errors", 1500, 80, 70, 0, 0, 1, 60, 10, 20, 40, 0};
    phases[5] = '{"reset", 3000, 90, 70, 1, 100, 1, 60, 20, 10, 10, 4};
    cfg = phases[0];
    errors = 0;
    now = 0;
    release_request = 1'b0;
    phase_requests = 0;
    requests_driven = 0;
    foreach (tag_used[t]) tag_used[t] = 1'b0;
    interleaved = 0;
    errors_beat0 = 0;
    errors_beat1 = 0;
    ar_stalls = 0;
    max_queued_all = 0;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    foreach (phases[p]) run_phase(phases[p]);

    $display("requests %0d, dones %0d (%0d with error), dropped by reset %0d", requests_seen,
             dones_seen, done_errors, dropped_by_reset);
    $display("records checked %0d (%0d rereads, %0d in the cycle after done)", reads_checked,
             rereads, reads_at_once);
    $display("interleaved beats %0d, errors on beat 0 %0d and beat 1 %0d, AR stalls %0d",
             interleaved, errors_beat0, errors_beat1, ar_stalls);
    $display("tag reuses %0d, back-to-back dones %0d, requests in the first cycle after reset %0d",
             tag_reuses, back_to_back_dones, first_cycle_requests);

    if (requests_seen != dones_seen + dropped_by_reset) fail("requests and dones do not match");
    if (max_queued_all < NumTags - NumTags / 8) fail("queue never came near full");
    if (interleaved == 0 || errors_beat0 == 0 || errors_beat1 == 0 || ar_stalls == 0 ||
        reads_at_once == 0 || rereads == 0 || back_to_back_dones == 0 ||
        first_cycle_requests < phases[5].resets || dropped_by_reset == 0) begin
      fail("coverage goal missed");
    end

    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
