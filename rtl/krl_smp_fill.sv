// Texel line fill
//
// Line requests wait in one small queue per tag bank and go onto AR in round robin, one per
// clock, while fewer than max_reads are outstanding. The line slot's low bits are the ARID and
// each ID keeps its line slots in issue order, so a returning beat finds its line from RID
// alone. Every beat is spread over the four data banks by texel parity and written as half rows,
// and the last beat reports the line done with any error of either beat.
module krl_smp_fill
  import krl_pkg::*;
  import krl_smp_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgDefault,
    localparam int unsigned ReadIdW = smp_read_id_w(Cfg)
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Line requests from the tags
    input  logic              [NumBanks-1:0] fill_push_i,
    input  krl_smp_fill_req_t [NumBanks-1:0] fill_req_i,
    output logic              [NumBanks-1:0] fill_full_o,

    // AXI4 read master
    output logic                  arvalid_o,
    input  logic                  arready_i,
    output logic [   ReadIdW-1:0] arid_o,
    output logic [Cfg.addr_w-1:0] araddr_o,
    output logic [   AxiLenW-1:0] arlen_o,
    output logic [  AxiSizeW-1:0] arsize_o,
    output logic [ AxiBurstW-1:0] arburst_o,
    output logic                  arlock_o,
    output logic [ AxiCacheW-1:0] arcache_o,
    output logic [  AxiProtW-1:0] arprot_o,
    output logic [   AxiQosW-1:0] arqos_o,
    input  logic                  rvalid_i,
    output logic                  rready_o,
    input  logic [   ReadIdW-1:0] rid_i,
    input  logic [  AxiDataW-1:0] rdata_i,
    input  logic [  AxiRespW-1:0] rresp_i,
    input  logic                  rlast_i,

    // Data bank write
    output logic                               wr_en_o,
    output logic [   LineW-1:0]                wr_line_o,
    output logic                               wr_half_o,
    output logic [NumBanks-1:0][BankHalfW-1:0] wr_data_o,

    // Line done
    output logic             done_o,
    output logic [LineW-1:0] done_line_o,
    output logic             done_error_o
);

  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned NumIds = Cfg.num_read_ids;
  localparam int unsigned MaxReads = Cfg.max_reads;
  localparam int unsigned IdBits = $clog2(NumIds);
  localparam int unsigned HighW = LineW - IdBits;
  localparam int unsigned LinesPerId = NumLines / NumIds;
  localparam int unsigned IdDepth = LinesPerId < MaxReads ? LinesPerId : MaxReads;
  localparam int unsigned ReadsW = $clog2(MaxReads + 1);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned ByteW = 8;
  localparam int unsigned BeatBytes = AxiDataW / ByteW;
  localparam int unsigned HalfBytes = BankHalfW / ByteW;
  localparam int unsigned NumSizes = 3;
  localparam int unsigned KeptAddrW = Cfg.addr_w - LineBytesW;

  typedef struct packed {
    logic [HighW-1:0] high;
    krl_smp_texel_e   texel_size;
  } id_entry_t;

  // Configuration checks
  if (NumIds != 2 ** IdBits || IdBits >= LineW || NumIds > NumLines) begin : gen_bad_ids
    $error("krl_smp_fill: num_read_ids must be a power of two, at most num_lines");
  end
  if (MaxReads < 1) begin : gen_bad_reads
    $error("krl_smp_fill: max_reads must be at least 1");
  end

  // Byte of a beat that lands in byte k of a bank's half row. The half row of beat 1 is laid out
  // as that of beat 0, shifted by 32 bytes in the line, so one map serves both beats.
  function automatic int unsigned beat_byte(int unsigned size_log2, int unsigned bank,
                                            int unsigned k);
    int unsigned tile_log2_width;
    int unsigned entry;
    int unsigned tx;
    int unsigned ty;
    tile_log2_width = int'(smp_tile_log2_width(krl_smp_texel_e'(size_log2)));
    entry = k >> size_log2;
    tx = 2 * (entry & ((1 << (tile_log2_width - 1)) - 1)) + (bank & 1);
    ty = 2 * (entry >> (tile_log2_width - 1)) + (bank >> 1);
    return (((ty << tile_log2_width) + tx) << size_log2) + (k & ((1 << size_log2) - 1));
  endfunction

  // Bank queues
  krl_smp_fill_req_t [NumBanks-1:0] queue_head;
  logic              [NumBanks-1:0] queue_empty;
  logic              [NumBanks-1:0] queue_pop;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_queue
    krl_fifo #(
        .Depth (QueueDepth),
        .data_t(krl_smp_fill_req_t)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (fill_push_i[bank]),
        .data_i (fill_req_i[bank]),
        .full_o (fill_full_o[bank]),
        .pop_i  (queue_pop[bank]),
        .data_o (queue_head[bank]),
        .empty_o(queue_empty[bank])
    );
  end

  // Issue onto AR
  logic                           ar_valid_q;
  krl_smp_fill_req_t              ar_q;
  logic                           ar_free;
  logic                           ar_fire;
  logic                           pick_found;
  logic              [ BankW-1:0] pick_bank;
  logic              [ BankW-1:0] rr_ptr_q;
  logic                           issue;
  logic                           done;
  logic              [ReadsW-1:0] reads_q;

  krl_rr_pick #(
      .Width(NumBanks)
  ) u_pick (
      .req_i  (~queue_empty),
      .ptr_i  (rr_ptr_q),
      .found_o(pick_found),
      .index_o(pick_bank)
  );

  // A read counts as outstanding from the AR register to its last beat
  assign ar_fire = ar_valid_q && arready_i;
  assign ar_free = !ar_valid_q || arready_i;
  assign issue   = pick_found && ar_free && (32'(reads_q) < MaxReads);

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      queue_pop[bank] = issue && (pick_bank == BankW'(bank));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_ptr_q   <= '0;
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
      reads_q    <= '0;
    end else begin
      if (issue) begin
        rr_ptr_q <= pick_bank + 1'b1;
      end
      if (ar_free) begin
        ar_valid_q <= issue;
        if (issue) begin
          ar_q <= queue_head[pick_bank];
        end
      end
      if (issue && !done) begin
        reads_q <= reads_q + 1'b1;
      end else if (done && !issue) begin
        reads_q <= reads_q - 1'b1;
      end
    end
  end

  assign arvalid_o = ar_valid_q;
  assign araddr_o  = {ar_q.addr[KeptAddrW-1:0], LineBytesW'(0)};
  assign arlen_o   = LineArLen;
  assign arsize_o  = LineArSize;
  assign arburst_o = AxiBurstIncr;
  assign arlock_o  = 1'b0;
  assign arcache_o = AxiCacheNormal;
  assign arprot_o  = '0;
  assign arqos_o   = '0;

  if (KeptAddrW < LineAddrW) begin : gen_unused_addr
    logic unused_addr;
    assign unused_addr = ^ar_q.addr[LineAddrW-1:KeptAddrW];
  end

  // Line slots in flight per ID
  id_entry_t                ar_entry;
  id_entry_t [  NumIds-1:0] id_head;
  logic      [  NumIds-1:0] id_empty;
  logic      [  NumIds-1:0] id_full;
  logic      [ ReadIdW-1:0] ar_id;
  logic                     beat_valid_q;
  logic      [ ReadIdW-1:0] beat_id_q;
  logic                     beat_last_q;
  logic                     beat_error_q;
  logic      [AxiDataW-1:0] beat_data_q;

  assign ar_entry.high = ar_q.line[LineW-1:IdBits];
  assign ar_entry.texel_size = ar_q.texel_size;

  if (IdBits > 0) begin : gen_ids
    assign ar_id = ar_q.line[IdBits-1:0];
  end else begin : gen_one_id
    assign ar_id = '0;
  end

  assign arid_o = ar_id;

  for (genvar id = 0; id < NumIds; id++) begin : gen_id_fifo
    krl_fifo #(
        .Depth (IdDepth),
        .data_t(id_entry_t)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (ar_fire && (ar_id == ReadIdW'(id))),
        .data_i (ar_entry),
        .full_o (id_full[id]),
        .pop_i  (done && (beat_id_q == ReadIdW'(id))),
        .data_o (id_head[id]),
        .empty_o(id_empty[id])
    );
  end

  // R beat register
  //
  // We register the R channel before the ID lookup to keep the input delay off the bank
  // writes. Every line has its rows before its read is issued, so RREADY rises at the first
  // clock after reset and stays high.
  logic rready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign rready_o = rready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_id_q    <= '0;
      beat_last_q  <= 1'b0;
      beat_error_q <= 1'b0;
    end else begin
      beat_valid_q <= rvalid_i && rready_o;
      if (rvalid_i && rready_o) begin
        beat_id_q    <= rid_i;
        beat_last_q  <= rlast_i;
        beat_error_q <= (rresp_i == AxiRespSlverr) || (rresp_i == AxiRespDecerr);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rvalid_i && rready_o) begin
      beat_data_q <= rdata_i;
    end
  end

  // Burst progress per ID
  //
  // Bursts of one ID never interleave, so one bit per ID tells beat 0 from beat 1 and one more
  // keeps the error of beat 0 until the last beat.
  logic      [NumIds-1:0] second_beat_q;
  logic      [NumIds-1:0] first_error_q;
  logic                   beat_second;
  id_entry_t              beat_entry;
  logic      [ LineW-1:0] beat_line;

  assign beat_second = second_beat_q[beat_id_q];
  assign beat_entry  = id_head[beat_id_q];

  if (IdBits > 0) begin : gen_beat_line
    assign beat_line = {beat_entry.high, beat_id_q[IdBits-1:0]};
  end else begin : gen_beat_line_one_id
    logic unused_beat_id;
    assign unused_beat_id = beat_id_q[0];
    assign beat_line = beat_entry.high;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_beat_q <= '0;
      first_error_q <= '0;
    end else if (beat_valid_q) begin
      second_beat_q[beat_id_q] <= !beat_last_q;
      first_error_q[beat_id_q] <= beat_error_q;
    end
  end

  assign done = beat_valid_q && beat_last_q;

  // Texel parity spread, one map per texel size
  logic [NumSizes-1:0][NumBanks-1:0][BankHalfW-1:0] spread;

  for (genvar size = 0; size < NumSizes; size++) begin : gen_size
    for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
      for (genvar k = 0; k < HalfBytes; k++) begin : gen_byte
        localparam int unsigned From = beat_byte(size, bank, k);
        if (From >= BeatBytes) begin : gen_bad_map
          $error("krl_smp_fill: texel map leaves the beat");
        end
        assign spread[size][bank][k*ByteW+:ByteW] = beat_data_q[From*ByteW+:ByteW];
      end
    end
  end

  // Bank writes and line done
  always_comb begin
    case (beat_entry.texel_size)
      KrlSmpTexel1: wr_data_o = spread[KrlSmpTexel1];
      KrlSmpTexel2: wr_data_o = spread[KrlSmpTexel2];
      default:      wr_data_o = spread[KrlSmpTexel4];
    endcase
  end

  assign wr_en_o      = beat_valid_q;
  assign wr_line_o    = beat_line;
  assign wr_half_o    = beat_second;
  assign done_o       = done;
  assign done_line_o  = beat_line;
  assign done_error_o = beat_error_q || first_error_q[beat_id_q];

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned BankLines = NumLines / NumBanks;
  localparam int unsigned RowW = $clog2(NumLines);

  // A build with fewer lines than a slot can name leaves the slot's top bits at zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RowW-1:0] line_row(logic [LineW-1:0] line);
    return RowW'(line);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lines queued or in flight, and reads accepted on AR
  logic [NumLines-1:0] line_busy_q;
  int unsigned axi_reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_busy_q <= '0;
      axi_reads_q <= 0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (fill_push_i[bank]) begin
          line_busy_q[line_row(fill_req_i[bank].line)] <= 1'b1;
        end
      end
      if (done) begin
        line_busy_q[line_row(beat_line)] <= 1'b0;
      end
      axi_reads_q <= axi_reads_q + 32'(ar_fire) - 32'(done);
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_push_checks
    push_line_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_push_i[bank] |-> 32'(fill_req_i[bank].line) / BankLines == bank);
    push_line_idle_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_push_i[bank] |-> !line_busy_q[line_row(
        fill_req_i[bank].line
    )]);
    push_size_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_push_i[bank] |-> fill_req_i[bank].texel_size inside {KrlSmpTexel1, KrlSmpTexel2,
        KrlSmpTexel4});
  end

  for (genvar a = 0; a < NumBanks; a++) begin : gen_push_pairs
    for (genvar b = a + 1; b < NumBanks; b++) begin : gen_pair
      push_distinct_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_push_i[a] && fill_push_i[b] |-> fill_req_i[a].line != fill_req_i[b].line);
    end
  end

  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid_o && !arready_i |=> arvalid_o && $stable(
      {arid_o, araddr_o, arlen_o, arsize_o, arburst_o, arlock_o, arcache_o, arprot_o, arqos_o}
  ));
  ar_line_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_o |-> line_busy_q[line_row(
      ar_q.line
  )]);
  id_fifo_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> !id_full[ar_id]);
  reads_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(reads_q) <= MaxReads);
  axi_reads_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_reads_q <= MaxReads && axi_reads_q + 32'(ar_valid_q) == 32'(reads_q));
  no_arvalid_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !arvalid_o);
  no_rready_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !rready_o);
  rready_after_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rready_o == $past(rst_ni));

  // Memory side
  beat_outstanding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_q |-> !id_empty[beat_id_q]);
  rlast_second_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_q |-> beat_last_q == beat_second);
  done_line_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> line_busy_q[line_row(
      beat_line
  )]);

  for (genvar id = 0; id < NumIds; id++) begin : gen_id_checks
    burst_open_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) second_beat_q[id] |-> !id_empty[id]);
  end
`endif

endmodule
