// Line fill proof harness
module krl_smp_fill_formal
  import krl_pkg::*;
  import krl_smp_pkg::*;
  import krl_smp_formal_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgFormal,
    localparam int unsigned ReadIdW = smp_read_id_w(Cfg),
    localparam int unsigned RowW = $clog2(Cfg.num_lines),
    localparam int unsigned BankRowW = RowW - BankW
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic           [NumBanks-1:0]               fill_push_i,
    input logic           [NumBanks-1:0][BankRowW-1:0] fill_row_i,
    input krl_smp_texel_e [NumBanks-1:0]               fill_size_i,
    input logic                                        arready_i,
    input logic                                        rvalid_i,
    input logic           [ ReadIdW-1:0]               rid_i,
    input logic           [AxiRespW-1:0]               rresp_i
);

  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned NumIds = Cfg.num_read_ids;
  localparam int unsigned MaxReads = Cfg.max_reads;
  localparam int unsigned LinesPerId = NumLines / NumIds;
  localparam int unsigned SlotW = LinesPerId > 1 ? $clog2(LinesPerId) : 1;
  localparam int unsigned CountW = $clog2(LinesPerId + 1);
  localparam int unsigned ReadsW = $clog2(NumLines + 1);

  // Line requests: the address names the line slot, so AR shows which line it reads
  krl_smp_fill_req_t [NumBanks-1:0] fill_req;
  logic [NumBanks-1:0] fill_full;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      fill_req[b].line = LineW'({BankW'(b), fill_row_i[b]});
      fill_req[b].addr = LineAddrW'({BankW'(b), fill_row_i[b]});
      fill_req[b].texel_size = fill_size_i[b];
    end
  end

  logic                                 arvalid;
  logic [   ReadIdW-1:0]                arid;
  logic [Cfg.addr_w-1:0]                araddr;
  logic [   AxiLenW-1:0]                arlen;
  logic [  AxiSizeW-1:0]                arsize;
  logic [ AxiBurstW-1:0]                arburst;
  logic                                 arlock;
  logic [ AxiCacheW-1:0]                arcache;
  logic [  AxiProtW-1:0]                arprot;
  logic [   AxiQosW-1:0]                arqos;
  logic                                 rready;
  logic                                 rlast;
  logic                                 wr_en;
  logic [     LineW-1:0]                wr_line;
  logic                                 wr_half;
  logic [  NumBanks-1:0][BankHalfW-1:0] wr_data;
  logic                                 done;
  logic [     LineW-1:0]                done_line;
  logic                                 done_error;

  krl_smp_fill #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fill_push_i (fill_push_i),
      .fill_req_i  (fill_req),
      .fill_full_o (fill_full),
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
      .rlast_i     (rlast),
      .wr_en_o     (wr_en),
      .wr_line_o   (wr_line),
      .wr_half_o   (wr_half),
      .wr_data_o   (wr_data),
      .done_o      (done),
      .done_line_o (done_line),
      .done_error_o(done_error)
  );

  // Reset first
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Lines in flight, lines waiting for AR, and the memory side's queue of reads per ID
  logic [NumLines-1:0] busy_q;
  logic [NumLines-1:0] queued_q;
  logic [RowW-1:0] id_row_q[NumIds][LinesPerId];
  logic [SlotW-1:0] id_head_q[NumIds];
  logic [SlotW-1:0] id_tail_q[NumIds];
  logic [CountW-1:0] id_count_q[NumIds];
  logic [NumIds-1:0] id_second_q;
  logic [NumIds-1:0] id_error_q;
  logic [RowW-1:0] ar_row;
  logic ar_fire;
  logic r_fire;
  logic r_error;

  assign ar_row  = araddr[LineBytesW+:RowW];
  assign ar_fire = arvalid && arready_i;
  assign r_fire  = rvalid_i && rready;
  assign r_error = rresp_i == AxiRespSlverr || rresp_i == AxiRespDecerr;
  assign rlast   = id_second_q[rid_i];

  // Expected bank write, a clock after its beat
  logic expect_valid_q;
  logic [RowW-1:0] expect_row_q;
  logic expect_half_q;
  logic expect_last_q;
  logic expect_error_q;
  logic beat_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= '0;
      queued_q       <= '0;
      id_second_q    <= '0;
      id_error_q     <= '0;
      expect_valid_q <= 1'b0;
      expect_row_q   <= '0;
      expect_half_q  <= 1'b0;
      expect_last_q  <= 1'b0;
      expect_error_q <= 1'b0;
      beat_error_q   <= 1'b0;
      for (int unsigned id = 0; id < NumIds; id++) begin
        id_head_q[id]  <= '0;
        id_tail_q[id]  <= '0;
        id_count_q[id] <= '0;
        for (int unsigned s = 0; s < LinesPerId; s++) begin
          id_row_q[id][s] <= '0;
        end
      end
    end else begin
      expect_valid_q <= r_fire;
      expect_row_q   <= id_row_q[rid_i][id_head_q[rid_i]];
      expect_half_q  <= id_second_q[rid_i];
      expect_last_q  <= rlast;
      expect_error_q <= r_error || (id_second_q[rid_i] && id_error_q[rid_i]);
      beat_error_q   <= r_error;
      if (done) begin
        busy_q[RowW'(done_line)] <= 1'b0;
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (fill_push_i[b]) begin
          busy_q[RowW'(fill_req[b].line)]   <= 1'b1;
          queued_q[RowW'(fill_req[b].line)] <= 1'b1;
        end
      end
      if (ar_fire) begin
        queued_q[ar_row] <= 1'b0;
        id_row_q[arid][id_tail_q[arid]] <= ar_row;
        id_tail_q[arid] <= id_tail_q[arid] + 1'b1;
      end
      if (r_fire) begin
        id_second_q[rid_i] <= !rlast;
        id_error_q[rid_i]  <= r_error;
        if (rlast) begin
          id_head_q[rid_i] <= id_head_q[rid_i] + 1'b1;
        end
      end
      for (int unsigned id = 0; id < NumIds; id++) begin
        if (ar_fire && arid == ReadIdW'(id) && !(r_fire && rlast && rid_i == ReadIdW'(id))) begin
          id_count_q[id] <= id_count_q[id] + 1'b1;
        end else if (!(ar_fire && arid == ReadIdW'(id)) && r_fire && rlast &&
                     rid_i == ReadIdW'(id)) begin
          id_count_q[id] <= id_count_q[id] - 1'b1;
        end
      end
    end
  end

  // Tag and AXI slave rules
  for (genvar b = 0; b < NumBanks; b++) begin : gen_push_rules
    push_room_m :
    assume property (@(posedge clk_i) !fill_push_i[b] || !fill_full[b]);
    push_idle_m :
    assume property (@(posedge clk_i) !fill_push_i[b] || !busy_q[RowW'(fill_req[b].line)]);
    push_size_m :
    assume property (@(posedge clk_i) !fill_push_i[b] || fill_size_i[b] != 2'd3);
  end

  r_outstanding_m :
  assume property (@(posedge clk_i) !rvalid_i || id_count_q[rid_i] != '0);

  // Reads outstanding
  logic [ReadsW-1:0] outstanding;

  always_comb begin
    outstanding = '0;
    for (int unsigned id = 0; id < NumIds; id++) begin
      outstanding += ReadsW'(id_count_q[id]);
    end
  end

  // Every read carries a queued line once, on the ID of its slot
  ar_queued_a :
  assert property (@(posedge clk_i) !rst_ni || !arvalid || (busy_q[ar_row] && queued_q[ar_row]));
  ar_id_a :
  assert property (@(posedge clk_i) !rst_ni || !arvalid || arid == ar_row[ReadIdW-1:0]);
  ar_burst_a :
  assert property (@(posedge clk_i) !rst_ni || !arvalid ||
    (arlen == LineArLen && arsize == LineArSize && arburst == AxiBurstIncr &&
     araddr[LineBytesW-1:0] == '0 && araddr >> (LineBytesW + RowW) == '0));
  ar_room_a :
  assert property (@(posedge clk_i) !rst_ni || !arvalid || 32'(id_count_q[arid]) < LinesPerId);
  reads_max_a :
  assert property (@(posedge clk_i) !rst_ni || 32'(outstanding) + 32'(arvalid) <= MaxReads);

  // Every beat lands in the line and half of its read, in order per ID, and the last reports
  // the line done with the error of either beat
  write_expected_a :
  assert property (@(posedge clk_i) !rst_ni || wr_en == expect_valid_q);
  write_line_a :
  assert property (@(posedge clk_i) !rst_ni || !wr_en ||
    (wr_line == LineW'(expect_row_q) && wr_half == expect_half_q));
  done_expected_a :
  assert property (@(posedge clk_i) !rst_ni || done == (expect_valid_q && expect_last_q));
  done_line_a :
  assert property (@(posedge clk_i) !rst_ni || !done ||
    (done_line == LineW'(expect_row_q) && done_error == expect_error_q && busy_q[expect_row_q]));
  rready_a :
  assert property (@(posedge clk_i) !rst_ni || !started_q || rready || !$past(rst_ni));

  // Invariants for the induction
  // They tie the bank queues, the AR register, the per-ID FIFOs and the beat register, read by
  // hierarchical name, to the shadow, so that the proof closes by k-induction.
  // Depth of the fill unit's bank queues
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueSlotW = $clog2(QueueDepth);
  localparam int unsigned HighW = LineW - $clog2(NumIds);

  krl_smp_fill_req_t queue_row[NumBanks][QueueDepth];
  logic [QueueDepth-1:0] in_queue[NumBanks];
  krl_smp_fill_req_t ar_entry;
  logic [4:0] held[NumLines];

  assign ar_entry = u_dut.ar_q;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_queue_rows
    always_comb begin
      for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
        queue_row[b][slot] = u_dut.gen_queue[b].u_queue.mem_q[slot];
        in_queue[b][slot] = 32'(QueueSlotW'(
            QueueSlotW'(slot) - u_dut.gen_queue[b].u_queue.rd_ptr_q
        )) < 32'(u_dut.gen_queue[b].u_queue.count_q);
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLines; l++) begin
      held[l] = 5'(u_dut.ar_valid_q && ar_entry.line == LineW'(l));
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
          held[l] += 5'(in_queue[b][slot] && queue_row[b][slot].line == LineW'(l));
        end
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_queue_state
    queue_pointers_a :
    assert property (@(posedge clk_i) !rst_ni ||
      (32'(u_dut.gen_queue[b].u_queue.count_q) <= QueueDepth &&
       u_dut.gen_queue[b].u_queue.wr_ptr_q == QueueSlotW'(
         u_dut.gen_queue[b].u_queue.rd_ptr_q + QueueSlotW'(u_dut.gen_queue[b].u_queue.count_q)
       )));
    for (genvar slot = 0; slot < QueueDepth; slot++) begin : gen_slot
      queue_row_a :
      assert property (@(posedge clk_i) !rst_ni || !in_queue[b][slot] ||
        (queue_row[b][slot].line >> RowW == '0 &&
         queue_row[b][slot].line[RowW-1-:BankW] == BankW'(b) &&
         queue_row[b][slot].addr == LineAddrW'(queue_row[b][slot].line) &&
         queue_row[b][slot].texel_size != 2'd3));
    end
  end

  ar_entry_a :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.ar_valid_q ||
    (ar_entry.line >> RowW == '0 && ar_entry.addr == LineAddrW'(ar_entry.line) &&
     ar_entry.texel_size != 2'd3));
  queued_busy_a :
  assert property (@(posedge clk_i) !rst_ni || (queued_q & ~busy_q) == '0);

  for (genvar l = 0; l < NumLines; l++) begin : gen_line_state
    held_a :
    assert property (@(posedge clk_i) !rst_ni || 32'(held[l]) == 32'(queued_q[l]));
  end

  // Each ID's FIFO holds the reads of the memory side's queue, and for one cycle after the last
  // beat also the read that finishes
  logic [NumIds-1:0] finishing;
  logic [CountW:0] window[NumIds];
  logic [RowW-1:0] model_row[NumIds][LinesPerId];
  logic [HighW-1:0] fifo_high[NumIds][LinesPerId];
  logic [LinesPerId-1:0] listed[NumIds];
  logic [4:0] reads[NumLines];
  logic finish_any;

  assign finish_any = u_dut.beat_valid_q && u_dut.beat_last_q;

  for (genvar id = 0; id < NumIds; id++) begin : gen_id_window
    logic [SlotW-1:0] first;
    logic [SlotW-1:0] fifo_first;

    assign finishing[id] = finish_any && u_dut.beat_id_q == ReadIdW'(id);
    assign window[id] = (CountW + 1)'(id_count_q[id]) + (CountW + 1)'(finishing[id]);
    assign first = id_head_q[id] - SlotW'(finishing[id]);
    assign fifo_first = u_dut.gen_id_fifo[id].u_fifo.rd_ptr_q;

    always_comb begin
      for (int unsigned j = 0; j < LinesPerId; j++) begin
        model_row[id][j] = id_row_q[id][first+SlotW'(j)];
        fifo_high[id][j] = u_dut.gen_id_fifo[id].u_fifo.mem_q[fifo_first+SlotW'(j)].high;
        listed[id][j] = 32'(j) < 32'(window[id]);
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLines; l++) begin
      reads[l] = '0;
    end
    for (int unsigned id = 0; id < NumIds; id++) begin
      for (int unsigned j = 0; j < LinesPerId; j++) begin
        if (listed[id][j]) begin
          reads[model_row[id][j]] += 1'b1;
        end
      end
    end
  end

  for (genvar id = 0; id < NumIds; id++) begin : gen_id_state
    id_count_a :
    assert property (@(posedge clk_i) !rst_ni ||
      (32'(window[id]) <= LinesPerId && 32'(id_count_q[id]) <= LinesPerId &&
       id_tail_q[id] == id_head_q[id] + SlotW'(id_count_q[id]) &&
       32'(u_dut.gen_id_fifo[id].u_fifo.count_q) == 32'(window[id]) &&
       u_dut.gen_id_fifo[id].u_fifo.wr_ptr_q ==
         u_dut.gen_id_fifo[id].u_fifo.rd_ptr_q + SlotW'(window[id])));
    id_burst_a :
    assert property (@(posedge clk_i) !rst_ni || !id_second_q[id] || id_count_q[id] != '0);

    for (genvar j = 0; j < LinesPerId; j++) begin : gen_read
      read_a :
      assert property (@(posedge clk_i) !rst_ni || !listed[id][j] ||
        (model_row[id][j][ReadIdW-1:0] == ReadIdW'(id) &&
         fifo_high[id][j] == HighW'(model_row[id][j] >> ReadIdW)));
    end

    // Burst progress lags the memory side by the beat register
    beat_progress_a :
    assert property (@(posedge clk_i) !rst_ni ||
      ((u_dut.beat_valid_q && u_dut.beat_id_q == ReadIdW'(id)) ?
         (u_dut.second_beat_q[id] == u_dut.beat_last_q && id_second_q[id] == !u_dut.beat_last_q &&
          u_dut.beat_error_q == id_error_q[id]) :
         (u_dut.second_beat_q[id] == id_second_q[id] &&
          (!id_second_q[id] || u_dut.first_error_q[id] == id_error_q[id]))));
  end

  for (genvar l = 0; l < NumLines; l++) begin : gen_line_reads
    reads_a :
    assert property (@(posedge clk_i) !rst_ni || 32'(reads[l]) == 32'(busy_q[l] && !queued_q[l]));
  end

  expect_a :
  assert property (@(posedge clk_i) !rst_ni ||
    (expect_valid_q == u_dut.beat_valid_q &&
     (!expect_valid_q ||
      (expect_row_q == RowW'({u_dut.id_head[u_dut.beat_id_q].high, u_dut.beat_id_q}) &&
       expect_half_q == u_dut.second_beat_q[u_dut.beat_id_q] &&
       expect_last_q == u_dut.beat_last_q &&
       (!expect_last_q ||
        expect_error_q == (u_dut.beat_error_q || u_dut.first_error_q[u_dut.beat_id_q]))))));
  reads_count_a :
  assert property (@(posedge clk_i) !rst_ni ||
    32'(u_dut.reads_q) == 32'(outstanding) + 32'(u_dut.ar_valid_q) + 32'(finish_any));

  // Reachability
  logic [NumIds-1:0] open_other;

  always_comb begin
    for (int unsigned id = 0; id < NumIds; id++) begin
      open_other[id] = id_second_q[id] && rid_i != ReadIdW'(id);
    end
  end

  interleaved_c :
  cover property (@(posedge clk_i) rst_ni && r_fire && id_second_q[rid_i] && open_other != '0);
  reads_max_c :
  cover property (@(posedge clk_i) rst_ni && 32'(outstanding) == MaxReads);
  id_full_c :
  cover property (@(posedge clk_i) rst_ni && 32'(id_count_q[0]) == LinesPerId && done);
  queue_full_c :
  cover property (@(posedge clk_i) rst_ni && fill_full[1] && ar_fire);
  error_c :
  cover property (@(posedge clk_i) rst_ni && done && done_error && !beat_error_q);

endmodule
