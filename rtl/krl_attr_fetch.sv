// Attribute record fetch
//
// Record requests are queued in a RAM in arrival order and issued on AR, with
// the tag's low bits as ARID. Each ID keeps an in-order FIFO of its tags' high
// bits, so a returning beat finds its tag from RID alone. The record words the
// build uses are written into the record buffer at that tag, and the last
// beat reports the tag done with any error response from either beat.
module krl_attr_fetch
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    localparam int unsigned TagW = tag_w(Cfg),
    localparam int unsigned AttrIdW = attr_id_w(Cfg)
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Record requests
    input logic             req_valid_i,
    input logic [ TagW-1:0] req_tag_i,
    input logic [AddrW-1:0] req_addr_i,

    // Record ready
    output logic            done_valid_o,
    output logic [TagW-1:0] done_tag_o,
    output logic            done_err_o,

    // Record buffer read
    input  logic                   rd_valid_i,
    input  logic        [TagW-1:0] rd_tag_i,
    output krl_record_t            rd_data_o,

    // AXI4 read master
    output logic                 arvalid_o,
    input  logic                 arready_i,
    output logic [  AttrIdW-1:0] arid_o,
    output logic [    AddrW-1:0] araddr_o,
    output logic [  AxiLenW-1:0] arlen_o,
    output logic [ AxiSizeW-1:0] arsize_o,
    output logic [AxiBurstW-1:0] arburst_o,
    output logic                 arlock_o,
    output logic [AxiCacheW-1:0] arcache_o,
    output logic [ AxiProtW-1:0] arprot_o,
    output logic [  AxiQosW-1:0] arqos_o,
    input  logic                 rvalid_i,
    output logic                 rready_o,
    input  logic [  AttrIdW-1:0] rid_i,
    input  logic [ AxiDataW-1:0] rdata_i,
    input  logic [ AxiRespW-1:0] rresp_i,
    input  logic                 rlast_i
);

  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned NumIds = Cfg.num_attr_ids;
  localparam int unsigned TagsPerId = NumTags / NumIds;
  localparam int unsigned SeqW = TagW > AttrIdW ? TagW - AttrIdW : 1;
  localparam int unsigned LineW = AddrW - RecordAlignW;
  localparam int unsigned CountW = $clog2(NumTags + 1);
  localparam int unsigned BeatWords = AxiDataW / Fp32W;
  localparam int unsigned NumVerts = 3;
  localparam int unsigned NrmFirstWord = 2 * NumVerts;
  localparam int unsigned KeptWords = Cfg.en_curvature ? BeatWords : NrmFirstWord;
  localparam int unsigned KeptW = KeptWords * Fp32W;
  localparam logic [AxiLenW-1:0] ArLen = AxiLenW'(RecordBeats - 1);
  localparam logic [AxiSizeW-1:0] ArSize = AxiSizeW'($clog2(AxiDataW / 8));

  typedef struct packed {
    logic [TagW-1:0]  tag;
    logic [LineW-1:0] line;
  } req_entry_t;

  localparam int unsigned EntryW = $bits(req_entry_t);

  typedef logic [SeqW-1:0] seq_t;

  // Configuration checks
  if (NumTags != 2 ** TagW || NumIds != 2 ** AttrIdW || NumIds > NumTags) begin : gen_cfg_error
    $error("num_tags and num_attr_ids must be powers of two, with no more IDs than tags");
  end

  // Request queue
  //
  // A request goes straight into the AR register when nothing older waits,
  // otherwise into the queue RAM. The RAM output register is the stage before
  // AR, so a backlog drains at one AR per clock.
  logic                    ar_valid_q;
  req_entry_t              ar_q;
  logic                    ar_free;
  logic                    ar_fire;
  logic                    req_bypass;
  req_entry_t              req_entry;
  logic                    queue_push;
  logic                    queue_pop;
  logic                    staged_to_ar;
  logic                    staged_valid_q;
  req_entry_t              staged_entry;
  logic       [  TagW-1:0] queue_wr_ptr_q;
  logic       [  TagW-1:0] queue_rd_ptr_q;
  logic       [CountW-1:0] queue_count_q;

  assign req_entry.tag = req_tag_i;
  assign req_entry.line = req_addr_i[AddrW-1:RecordAlignW];

  assign ar_fire = ar_valid_q && arready_i;
  assign ar_free = !ar_valid_q || arready_i;
  assign staged_to_ar = staged_valid_q && ar_free;
  assign req_bypass = req_valid_i && ar_free && !staged_valid_q && (queue_count_q == '0);
  assign queue_push = req_valid_i && !req_bypass;
  assign queue_pop = (queue_count_q != '0) && (!staged_valid_q || staged_to_ar);

  krl_ram_1r1w #(
      .Depth(NumTags),
      .Width(EntryW)
  ) u_queue_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (queue_push),
      .wr_addr_i(queue_wr_ptr_q),
      .wr_data_i(req_entry),
      .rd_en_i  (queue_pop),
      .rd_addr_i(queue_rd_ptr_q),
      .rd_data_o(staged_entry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_ptr_q <= '0;
      queue_rd_ptr_q <= '0;
      queue_count_q  <= '0;
      staged_valid_q <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_wr_ptr_q <= queue_wr_ptr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_ptr_q <= queue_rd_ptr_q + 1'b1;
      end
      if (queue_push && !queue_pop) begin
        queue_count_q <= queue_count_q + 1'b1;
      end else if (queue_pop && !queue_push) begin
        queue_count_q <= queue_count_q - 1'b1;
      end
      if (queue_pop) begin
        staged_valid_q <= 1'b1;
      end else if (staged_to_ar) begin
        staged_valid_q <= 1'b0;
      end
    end
  end

  // AR register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
    end else if (ar_free) begin
      ar_valid_q <= staged_to_ar || req_bypass;
      if (staged_to_ar) begin
        ar_q <= staged_entry;
      end else if (req_bypass) begin
        ar_q <= req_entry;
      end
    end
  end

  assign arvalid_o = ar_valid_q;
  assign arid_o    = ar_q.tag[AttrIdW-1:0];
  assign araddr_o  = {ar_q.line, RecordAlignW'(0)};
  assign arlen_o   = ArLen;
  assign arsize_o  = ArSize;
  assign arburst_o = AxiBurstIncr;
  assign arlock_o  = 1'b0;
  assign arcache_o = AxiCacheNormal;
  assign arprot_o  = '0;
  assign arqos_o   = '0;

  // Outstanding reads per ID
  seq_t               ar_seq;
  seq_t [ NumIds-1:0] id_head;
  logic [ NumIds-1:0] id_empty;
  logic [ NumIds-1:0] id_full;
  logic               beat_valid_q;
  logic [AttrIdW-1:0] beat_id_q;
  logic               beat_last_q;
  logic               beat_err_q;
  logic [  KeptW-1:0] beat_data_q;

  if (TagW > AttrIdW) begin : gen_seq
    assign ar_seq = ar_q.tag[TagW-1:AttrIdW];
  end else begin : gen_no_seq
    assign ar_seq = '0;
  end

  for (genvar id = 0; id < NumIds; id++) begin : gen_id_fifo
    krl_fifo #(
        .Depth (TagsPerId),
        .data_t(seq_t)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (ar_fire && (arid_o == AttrIdW'(id))),
        .data_i (ar_seq),
        .full_o (id_full[id]),
        .pop_i  (beat_valid_q && beat_last_q && (beat_id_q == AttrIdW'(id))),
        .data_o (id_head[id]),
        .empty_o(id_empty[id])
    );
  end

  // R beat register
  //
  // We register the R channel before the ID lookup to keep the input delay
  // off the record buffer write. Every read has its buffer row before it is
  // issued, so RREADY rises at the first clock after reset and stays high.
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
      beat_err_q   <= 1'b0;
    end else begin
      beat_valid_q <= rvalid_i && rready_o;
      if (rvalid_i && rready_o) begin
        beat_id_q   <= rid_i;
        beat_last_q <= rlast_i;
        beat_err_q  <= (rresp_i == AxiRespSlverr) || (rresp_i == AxiRespDecerr);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rvalid_i && rready_o) begin
      beat_data_q <= rdata_i[KeptW-1:0];
    end
  end

  // Burst progress per ID
  //
  // Bursts of one ID never interleave, so one bit per ID tells beat 0 from
  // beat 1 and one more keeps the error of beat 0 until the last beat. The
  // error bit is only read at a last beat, after beat 0 has rewritten it.
  logic [NumIds-1:0] second_beat_q;
  logic [NumIds-1:0] first_err_q;
  logic              beat_second;
  logic [  TagW-1:0] beat_tag;

  assign beat_second = second_beat_q[beat_id_q];
  assign beat_tag = TagW'({id_head[beat_id_q], beat_id_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_beat_q <= '0;
      first_err_q   <= '0;
    end else if (beat_valid_q) begin
      second_beat_q[beat_id_q] <= !beat_last_q;
      first_err_q[beat_id_q]   <= beat_err_q;
    end
  end

  assign done_valid_o = beat_valid_q && beat_last_q;
  assign done_tag_o   = beat_tag;
  assign done_err_o   = beat_err_q || first_err_q[beat_id_q];

  // Record buffer
  // Only builds with the curvature term keep the normals, two of them in beat 0 and the third
  // as the first word of beat 1.
  logic [KeptWords-1:0][ Fp32W-1:0] beat0_words;
  logic [ NumVerts-1:0][2*OctW-1:0] normals;

  krl_ram_1r1w #(
      .Depth(NumTags),
      .Width(KeptW)
  ) u_beat0_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (beat_valid_q && !beat_second),
      .wr_addr_i(beat_tag),
      .wr_data_i(beat_data_q),
      .rd_en_i  (rd_valid_i),
      .rd_addr_i(rd_tag_i),
      .rd_data_o(beat0_words)
  );

  if (Cfg.en_curvature) begin : gen_normals
    logic [Fp32W-1:0] beat1_word;

    krl_ram_1r1w #(
        .Depth(NumTags),
        .Width(Fp32W)
    ) u_beat1_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (beat_valid_q && beat_second),
        .wr_addr_i(beat_tag),
        .wr_data_i(beat_data_q[Fp32W-1:0]),
        .rd_en_i  (rd_valid_i),
        .rd_addr_i(rd_tag_i),
        .rd_data_o(beat1_word)
    );

    assign normals = {beat1_word, beat0_words[NrmFirstWord+1], beat0_words[NrmFirstWord]};
  end else begin : gen_no_normals
    logic unused_rdata;

    assign unused_rdata = ^rdata_i[AxiDataW-1:KeptW];
    assign normals = '0;
  end

  always_comb begin
    for (int k = 0; k < NumVerts; k++) begin
      rd_data_o.uv[k][0] = beat0_words[2*k];
      rd_data_o.uv[k][1] = beat0_words[2*k+1];
    end
    rd_data_o.nrm = normals;
  end

  // Assertions
`ifndef SYNTHESIS
  // Tags with a read in flight
  logic [NumTags-1:0] tag_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
    end else begin
      if (req_valid_i) begin
        tag_busy_q[req_tag_i] <= 1'b1;
      end
      if (done_valid_o) begin
        tag_busy_q[done_tag_o] <= 1'b0;
      end
    end
  end

  req_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |=> !req_valid_i);
  req_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i |-> req_addr_i[RecordAlignW-1:0] == '0);
  req_tag_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> !tag_busy_q[req_tag_i]);
  done_tag_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> tag_busy_q[done_tag_o]);
  // Dispatch also reads the record of a screened hit, which was never
  // fetched, so we only check that no read is in flight for the tag.
  rd_not_in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> !tag_busy_q[rd_tag_i]);
  queue_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_push |-> 32'(queue_count_q) < NumTags);
  queue_occupancy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(queue_count_q) + 32'(staged_valid_q) + 32'(ar_valid_q) <= NumTags);
  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid_o && !arready_i |=> arvalid_o && $stable(
      {arid_o, araddr_o, arlen_o, arsize_o, arburst_o, arlock_o, arcache_o, arprot_o, arqos_o}
  ));
  no_arvalid_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !arvalid_o);
  no_rready_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !rready_o);
  rready_after_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rready_o == $past(rst_ni));
  beat_outstanding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_q |-> !id_empty[beat_id_q]);
  rlast_second_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_q |-> beat_last_q == beat_second);
  id_fifo_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> !id_full[arid_o]);

  // Per-ID order: record ready comes for the oldest read issued on its ID, once per read
  logic [NumTags-1:0] issued_q;
  logic [TagW-1:0] issue_count_q[NumIds];
  logic [TagW-1:0] done_count_q[NumIds];
  logic [TagW-1:0] issue_order_q[NumTags];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      for (int unsigned id = 0; id < NumIds; id++) begin
        issue_count_q[id] <= '0;
        done_count_q[id]  <= '0;
      end
      for (int unsigned t = 0; t < NumTags; t++) begin
        issue_order_q[t] <= '0;
      end
    end else begin
      if (done_valid_o) begin
        issued_q[done_tag_o] <= 1'b0;
        done_count_q[beat_id_q] <= done_count_q[beat_id_q] + 1'b1;
      end
      if (ar_fire) begin
        issued_q[ar_q.tag] <= 1'b1;
        issue_count_q[arid_o] <= issue_count_q[arid_o] + 1'b1;
        issue_order_q[ar_q.tag] <= issue_count_q[arid_o];
      end
    end
  end

  ar_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_fire |-> tag_busy_q[ar_q.tag] && !issued_q[ar_q.tag]);
  done_issued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> issued_q[done_tag_o]);
  done_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o |-> issue_order_q[done_tag_o] == done_count_q[beat_id_q]);

  // Requests waiting for AR
  logic [NumTags-1:0] waiting;
  int unsigned waiting_count;
  logic [TagW-1:0] queue_tag_q[NumTags];

  assign waiting = tag_busy_q & ~issued_q;
  assign waiting_count = $countones(waiting);

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_tag_q[queue_wr_ptr_q] <= req_tag_i;
    end
  end

  queue_pointers_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_wr_ptr_q == queue_rd_ptr_q + TagW'(queue_count_q));
  queued_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(queue_count_q) + 32'(staged_valid_q) + 32'(ar_valid_q) ==
      waiting_count);
  staged_waiting_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    staged_valid_q |-> waiting[staged_entry.tag]);
  ar_waiting_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_q |-> waiting[ar_q.tag]);

  for (genvar slot = 0; slot < NumTags; slot++) begin : gen_queue_checks
    logic [TagW-1:0] offset;

    assign offset = TagW'(slot) - queue_rd_ptr_q;

    queued_waiting_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(offset) < 32'(queue_count_q) |-> waiting[queue_tag_q[slot]]);
  end

  // Reads in flight per ID
  for (genvar id = 0; id < NumIds; id++) begin : gen_id_checks
    id_empty_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      id_empty[id] == (issue_count_q[id] == done_count_q[id]));
    burst_open_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) second_beat_q[id] |-> !id_empty[id]);
  end
`endif

endmodule
