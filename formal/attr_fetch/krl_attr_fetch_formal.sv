// Attribute fetch proof harness
module krl_attr_fetch_formal
  import krl_pkg::*;
  import krl_formal_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgFormal,
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned NumIds = Cfg.num_attr_ids,
    localparam int unsigned TagW = tag_w(Cfg),
    localparam int unsigned AttrIdW = attr_id_w(Cfg)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                req_valid_i,
    input logic [    TagW-1:0] req_tag_i,
    input logic                arready_i,
    input logic                rvalid_i,
    input logic [ AttrIdW-1:0] rid_i,
    input logic [AxiRespW-1:0] rresp_i
);

  localparam int unsigned TagsPerId = NumTags / NumIds;
  localparam int unsigned SlotW = $clog2(TagsPerId);
  localparam int unsigned CountW = $clog2(TagsPerId + 1);

  logic        [    AddrW-1:0] req_addr;
  logic                        done_valid;
  logic        [     TagW-1:0] done_tag;
  logic                        done_err;
  krl_record_t                 rd_data;
  logic                        arvalid;
  logic        [  AttrIdW-1:0] arid;
  logic        [    AddrW-1:0] araddr;
  logic        [  AxiLenW-1:0] arlen;
  logic        [ AxiSizeW-1:0] arsize;
  logic        [AxiBurstW-1:0] arburst;
  logic                        arlock;
  logic        [AxiCacheW-1:0] arcache;
  logic        [ AxiProtW-1:0] arprot;
  logic        [  AxiQosW-1:0] arqos;
  logic                        rready;
  logic                        rlast;

  // The record address names its tag, so AR shows which request it carries
  assign req_addr = AddrW'({req_tag_i, RecordAlignW'(0)});

  krl_attr_fetch #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .req_tag_i   (req_tag_i),
      .req_addr_i  (req_addr),
      .done_valid_o(done_valid),
      .done_tag_o  (done_tag),
      .done_err_o  (done_err),
      .rd_valid_i  (1'b0),
      .rd_tag_i    ('0),
      .rd_data_o   (rd_data),
      .arvalid_o   (arvalid),
      .arready_i   (arready_i),
      .arid_o      (arid),
      .araddr_o    (araddr),
      .arlen_o     (arlen),
      .arsize_o    (arsize),
      .arburst_o   (arburst),
      .arlock_o    (arlock),
      .arcache_o   (arcache),
      .arprot_o    (arprot),
      .arqos_o     (arqos),
      .rvalid_i    (rvalid_i),
      .rready_o    (rready),
      .rid_i       (rid_i),
      .rdata_i     ('0),
      .rresp_i     (rresp_i),
      .rlast_i     (rlast)
  );

  // Reset first
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Requests in flight and reads issued
  logic [NumTags-1:0] busy_q;
  logic [NumTags-1:0] issued_q;
  logic req_q;
  logic [TagW-1:0] ar_tag;
  logic ar_fire;
  logic r_fire;
  logic r_err;

  assign ar_tag  = araddr[RecordAlignW+:TagW];
  assign ar_fire = arvalid && arready_i;
  assign r_fire  = rvalid_i && rready;
  assign r_err   = rresp_i == AxiRespSlverr || rresp_i == AxiRespDecerr;

  // Memory side: per-ID queues of issued tags, two beats per burst
  logic [TagW-1:0] id_tag_q[NumIds][TagsPerId];
  logic [SlotW-1:0] id_head_q[NumIds];
  logic [SlotW-1:0] id_tail_q[NumIds];
  logic [CountW-1:0] id_count_q[NumIds];
  logic [NumIds-1:0] id_second_q;
  logic [NumIds-1:0] id_err_q;

  assign rlast = id_second_q[rid_i];

  // Expected record ready
  logic expect_valid_q;
  logic [TagW-1:0] expect_tag_q;
  logic expect_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= '0;
      issued_q       <= '0;
      req_q          <= 1'b0;
      id_second_q    <= '0;
      id_err_q       <= '0;
      expect_valid_q <= 1'b0;
      expect_tag_q   <= '0;
      expect_err_q   <= 1'b0;
      for (int unsigned id = 0; id < NumIds; id++) begin
        id_head_q[id]  <= '0;
        id_tail_q[id]  <= '0;
        id_count_q[id] <= '0;
        for (int unsigned s = 0; s < TagsPerId; s++) begin
          id_tag_q[id][s] <= '0;
        end
      end
    end else begin
      req_q          <= req_valid_i;
      expect_valid_q <= r_fire && rlast;
      expect_tag_q   <= id_tag_q[rid_i][id_head_q[rid_i]];
      expect_err_q   <= r_err || id_err_q[rid_i];
      if (done_valid) begin
        busy_q[done_tag]   <= 1'b0;
        issued_q[done_tag] <= 1'b0;
      end
      if (req_valid_i) begin
        busy_q[req_tag_i] <= 1'b1;
      end
      if (ar_fire) begin
        issued_q[ar_tag] <= 1'b1;
        id_tag_q[arid][id_tail_q[arid]] <= ar_tag;
        id_tail_q[arid] <= id_tail_q[arid] + 1'b1;
      end
      if (r_fire) begin
        id_second_q[rid_i] <= !rlast;
        id_err_q[rid_i]    <= r_err;
        if (rlast) begin
          id_head_q[rid_i] <= id_head_q[rid_i] + 1'b1;
        end
      end
      for (int unsigned id = 0; id < NumIds; id++) begin
        if (ar_fire && arid == AttrIdW'(id) && !(r_fire && rlast && rid_i == AttrIdW'(id))) begin
          id_count_q[id] <= id_count_q[id] + 1'b1;
        end else if (!(ar_fire && arid == AttrIdW'(id)) && r_fire && rlast && rid_i == AttrIdW'(id)) begin
          id_count_q[id] <= id_count_q[id] - 1'b1;
        end
      end
    end
  end

  // Intake rules and AXI slave rules
  req_spacing_m :
  assume property (@(posedge clk_i) !req_valid_i || !req_q);
  req_free_m :
  assume property (@(posedge clk_i) !req_valid_i || !busy_q[req_tag_i]);
  r_outstanding_m :
  assume property (@(posedge clk_i) !rvalid_i || id_count_q[rid_i] != '0);

  // Reads carry a waiting request once, on the ID of its tag
  ar_request_a :
  assert property (@(posedge clk_i) !rst_ni || !arvalid || (busy_q[ar_tag] && !issued_q[ar_tag]));
  ar_id_a :
  assert property (@(posedge clk_i) !rst_ni || !arvalid || arid == ar_tag[AttrIdW-1:0]);
  ar_room_a :
  assert property (@(posedge clk_i) !rst_ni || !arvalid || 32'(id_count_q[arid]) < TagsPerId);
  ar_burst_a :
  assert property (@(posedge clk_i) !rst_ni || !arvalid || 32'(arlen) == RecordBeats - 1);

  // One record ready per read, in order per ID, with the error of either beat
  done_expected_a :
  assert property (@(posedge clk_i) !rst_ni || done_valid == expect_valid_q);
  done_tag_a :
  assert property (@(posedge clk_i) !rst_ni || !done_valid || done_tag == expect_tag_q);
  done_err_a :
  assert property (@(posedge clk_i) !rst_ni || !done_valid || done_err == expect_err_q);
  done_busy_a :
  assert property (@(posedge clk_i) !rst_ni || !done_valid || (busy_q[done_tag] && issued_q[done_tag]));

  // No request is lost before AR
  int unsigned waiting_count;

  assign waiting_count = $countones(busy_q & ~issued_q);

  queued_a :
  assert property (@(posedge clk_i) !rst_ni || waiting_count ==
    32'(u_dut.queue_count_q) + 32'(u_dut.staged_valid_q) + 32'(u_dut.ar_valid_q));

  // Invariants for the induction
  // They tie the request queue, the per-ID FIFOs and the burst registers, read by hierarchical
  // name, to the shadow, so that the proof closes by k-induction.
  localparam int unsigned LineW = AddrW - RecordAlignW;
  localparam int unsigned SeqW = TagW - AttrIdW;
  localparam int unsigned QueueCountW = $clog2(NumTags + 1);

  typedef struct packed {
    logic [TagW-1:0]  tag;
    logic [LineW-1:0] line;
  } entry_t;

  entry_t queue_row[NumTags];
  entry_t staged;
  entry_t ar_entry;
  logic [NumTags-1:0] in_queue;
  logic [QueueCountW-1:0] held[NumTags];

  assign staged   = u_dut.staged_entry;
  assign ar_entry = u_dut.ar_q;

  always_comb begin
    for (int unsigned slot = 0; slot < NumTags; slot++) begin
      queue_row[slot] = u_dut.u_queue_ram.u_ram.gen_flops.mem_q[slot];
      in_queue[slot]  = 32'(TagW'(slot - 32'(u_dut.queue_rd_ptr_q))) < 32'(u_dut.queue_count_q);
    end
    for (int unsigned t = 0; t < NumTags; t++) begin
      held[t] = QueueCountW'(u_dut.staged_valid_q && staged.tag == TagW'(t)) +
          QueueCountW'(u_dut.ar_valid_q && ar_entry.tag == TagW'(t));
      for (int unsigned slot = 0; slot < NumTags; slot++) begin
        held[t] += QueueCountW'(in_queue[slot] && queue_row[slot].tag == TagW'(t));
      end
    end
  end

  queue_pointers_a :
  assert property (@(posedge clk_i) !rst_ni ||
    (32'(u_dut.queue_count_q) <= NumTags &&
     u_dut.queue_wr_ptr_q == u_dut.queue_rd_ptr_q + TagW'(u_dut.queue_count_q)));
  issued_busy_a :
  assert property (@(posedge clk_i) !rst_ni || (issued_q & ~busy_q) == '0);
  staged_line_a :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.staged_valid_q ||
    staged.line == LineW'(staged.tag));
  ar_line_a :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.ar_valid_q ||
    ar_entry.line == LineW'(ar_entry.tag));

  for (genvar slot = 0; slot < NumTags; slot++) begin : gen_slot_state
    queue_line_a :
    assert property (@(posedge clk_i) !rst_ni || !in_queue[slot] ||
      queue_row[slot].line == LineW'(queue_row[slot].tag));
  end

  for (genvar t = 0; t < NumTags; t++) begin : gen_tag_state
    held_a :
    assert property (@(posedge clk_i) !rst_ni || 32'(held[t]) == 32'(busy_q[t] && !issued_q[t]));
  end

  // Each ID's FIFO holds the reads of the memory side's queue, and for one cycle after the last
  // beat also the read that finishes.
  logic [NumIds-1:0] finishing;
  logic [CountW-1:0] window[NumIds];
  logic [TagW-1:0] model_tag[NumIds][TagsPerId];
  logic [SeqW-1:0] fifo_seq[NumIds][TagsPerId];
  logic [TagsPerId-1:0] listed[NumIds];
  logic [CountW:0] reads[NumTags];

  for (genvar id = 0; id < NumIds; id++) begin : gen_id_window
    logic [SlotW-1:0] first;
    logic [SlotW-1:0] fifo_first;

    assign finishing[id] = u_dut.beat_valid_q && u_dut.beat_last_q &&
        u_dut.beat_id_q == AttrIdW'(id);
    assign window[id] = id_count_q[id] + CountW'(finishing[id]);
    assign first = id_head_q[id] - SlotW'(finishing[id]);
    assign fifo_first = u_dut.gen_id_fifo[id].u_fifo.rd_ptr_q;

    always_comb begin
      for (int unsigned j = 0; j < TagsPerId; j++) begin
        model_tag[id][j] = id_tag_q[id][first+SlotW'(j)];
        fifo_seq[id][j] = u_dut.gen_id_fifo[id].u_fifo.mem_q[fifo_first+SlotW'(j)];
        listed[id][j] = 32'(j) < 32'(window[id]);
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      reads[t] = '0;
    end
    for (int unsigned id = 0; id < NumIds; id++) begin
      for (int unsigned j = 0; j < TagsPerId; j++) begin
        if (listed[id][j]) begin
          reads[model_tag[id][j]] += 1'b1;
        end
      end
    end
  end

  for (genvar id = 0; id < NumIds; id++) begin : gen_id_state
    id_count_a :
    assert property (@(posedge clk_i) !rst_ni ||
      (32'(window[id]) <= TagsPerId && id_tail_q[id] == id_head_q[id] + SlotW'(id_count_q[id]) &&
       u_dut.gen_id_fifo[id].u_fifo.count_q == window[id] &&
       u_dut.gen_id_fifo[id].u_fifo.wr_ptr_q ==
         u_dut.gen_id_fifo[id].u_fifo.rd_ptr_q + SlotW'(window[id])));
    id_burst_a :
    assert property (@(posedge clk_i) !rst_ni || !id_second_q[id] || id_count_q[id] != '0);

    for (genvar j = 0; j < TagsPerId; j++) begin : gen_read
      read_a :
      assert property (@(posedge clk_i) !rst_ni || !listed[id][j] ||
        (model_tag[id][j][AttrIdW-1:0] == AttrIdW'(id) &&
         fifo_seq[id][j] == model_tag[id][j][TagW-1:AttrIdW]));
    end

    // Burst progress lags the memory side by the beat register
    beat_progress_a :
    assert property (@(posedge clk_i) !rst_ni ||
      ((u_dut.beat_valid_q && u_dut.beat_id_q == AttrIdW'(id)) ?
         (u_dut.second_beat_q[id] == u_dut.beat_last_q && id_second_q[id] == !u_dut.beat_last_q &&
          u_dut.beat_err_q == id_err_q[id]) :
         (u_dut.second_beat_q[id] == id_second_q[id] &&
          (!id_second_q[id] || u_dut.first_err_q[id] == id_err_q[id]))));
  end

  for (genvar t = 0; t < NumTags; t++) begin : gen_tag_reads
    reads_a :
    assert property (@(posedge clk_i) !rst_ni || 32'(reads[t]) == 32'(issued_q[t]));
  end

  expect_a :
  assert property (@(posedge clk_i) !rst_ni ||
    (expect_valid_q == (u_dut.beat_valid_q && u_dut.beat_last_q) &&
     (!expect_valid_q ||
      (expect_tag_q == TagW'({u_dut.id_head[u_dut.beat_id_q], u_dut.beat_id_q}) &&
       expect_err_q == (u_dut.beat_err_q || u_dut.first_err_q[u_dut.beat_id_q])))));

  // Reachability
  ids_full_c :
  cover property (@(posedge clk_i) rst_ni && 32'(id_count_q[0]) == TagsPerId && done_valid);
  interleaved_c :
  cover property (@(posedge clk_i) rst_ni && r_fire && id_second_q != '0 && !rlast);

endmodule
