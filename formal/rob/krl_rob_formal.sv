// Reorder buffer proof harness
module krl_rob_formal
  import krl_pkg::*;
  import krl_formal_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgFormal,
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned NumWarps = Cfg.num_warps,
    localparam int unsigned TagW = tag_w(Cfg)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             append_valid_i,
    input logic [ TagW-1:0] append_tag_i,
    input logic [WarpW-1:0] append_warp_i,
    input logic             res_valid_i,
    input logic [ TagW-1:0] res_tag_i,
    input logic             rsp_ready_i
);

  // Sequence numbers count appends per warp. More hits than SeqW can name are never in flight,
  // because the tags, the read stage and the output queue hold at most NumTags + 4.
  localparam int unsigned SeqW = 4;
  localparam int unsigned WarpIdxW = $clog2(NumWarps);
  // The lane row also keeps the warp bits above the list index, all zero here
  // because the appended warps are below NumWarps
  localparam int unsigned LaneRowW = LaneW + WarpW - WarpIdxW;
  localparam int unsigned NumSeq = 2 ** SeqW;
  // Cycles a finished oldest hit of a warp waits for its response while the texture unit is ready
  localparam int unsigned RetireWaitMax = NumWarps + 1;
  localparam int unsigned WaitW = 4;

  typedef logic [SeqW-1:0] seq_t;

  logic         [  LaneW-1:0] append_lane;
  krl_result_t                res;
  logic         [NumTags-1:0] head;
  logic                       free_valid;
  logic         [   TagW-1:0] free_tag;
  logic                       rsp_valid;
  krl_hit_rsp_t               rsp;

  krl_rob #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append_valid_i),
      .append_tag_i  (append_tag_i),
      .append_warp_i (append_warp_i),
      .append_lane_i (append_lane),
      .res_valid_i   (res_valid_i),
      .res_tag_i     (res_tag_i),
      .res_i         (res),
      .head_o        (head),
      .free_valid_o  (free_valid),
      .free_tag_o    (free_tag),
      .rsp_valid_o   (rsp_valid),
      .rsp_ready_i   (rsp_ready_i),
      .rsp_o         (rsp)
  );

  // Reset first
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Shadow of every tag and warp
  logic [NumTags-1:0] owned_q;
  logic [NumTags-1:0] finished_q;
  logic [WarpIdxW-1:0] tag_warp_q[NumTags];
  seq_t tag_seq_q[NumTags];
  seq_t appended_q[NumWarps];
  seq_t returned_q[NumWarps];
  logic [NumSeq-1:0] seq_done_q[NumWarps];

  logic [WarpIdxW-1:0] append_warp;
  logic [WarpIdxW-1:0] res_warp;
  logic [WarpIdxW-1:0] rsp_warp;
  logic pop;

  assign append_warp = WarpIdxW'(append_warp_i);
  assign res_warp = tag_warp_q[res_tag_i];
  assign rsp_warp = WarpIdxW'(rsp.warp);
  assign pop = rsp_valid && rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q    <= '0;
      finished_q <= '0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        tag_warp_q[t] <= '0;
        tag_seq_q[t]  <= '0;
      end
      for (int unsigned w = 0; w < NumWarps; w++) begin
        appended_q[w] <= '0;
        returned_q[w] <= '0;
        seq_done_q[w] <= '0;
      end
    end else begin
      if (free_valid) begin
        owned_q[free_tag] <= 1'b0;
      end
      if (res_valid_i) begin
        finished_q[res_tag_i] <= 1'b1;
        seq_done_q[res_warp][tag_seq_q[res_tag_i]] <= 1'b1;
      end
      if (pop) begin
        returned_q[rsp_warp] <= returned_q[rsp_warp] + 1'b1;
        seq_done_q[rsp_warp][returned_q[rsp_warp]] <= 1'b0;
      end
      if (append_valid_i) begin
        owned_q[append_tag_i]    <= 1'b1;
        finished_q[append_tag_i] <= 1'b0;
        tag_warp_q[append_tag_i] <= append_warp;
        tag_seq_q[append_tag_i]  <= appended_q[append_warp];
        appended_q[append_warp]  <= appended_q[append_warp] + 1'b1;
      end
    end
  end

  // Each hit carries its warp and sequence number as lane and as result
  assign append_lane = LaneW'(appended_q[append_warp]);

  always_comb begin
    res     = '0;
    res.lod = LodW'({res_warp, tag_seq_q[res_tag_i]});
  end

  // Intake and cone update rules
  append_free_m :
  assume property (@(posedge clk_i) !append_valid_i || !owned_q[append_tag_i]);
  append_warp_m :
  assume property (@(posedge clk_i) !append_valid_i || 32'(append_warp_i) < NumWarps);
  res_owned_m :
  assume property (@(posedge clk_i) !res_valid_i || (owned_q[res_tag_i] && !finished_q[res_tag_i]));

  // Per-warp order and exactly once
  rsp_warp_a :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid || 32'(rsp.warp) < NumWarps);
  rsp_in_flight_a :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid || appended_q[rsp_warp] != returned_q[rsp_warp]);
  rsp_order_a :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid || rsp.lane == LaneW'(returned_q[rsp_warp]));
  rsp_finished_a :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid || seq_done_q[rsp_warp][returned_q[rsp_warp]]);
  rsp_result_a :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid || rsp.lod == LodW'({rsp_warp, rsp.lane[SeqW-1:0]}));
  // The tag returns one cycle after its pick, which may come in the cycle its
  // result is written.
  logic            res_last_valid_q;
  logic [TagW-1:0] res_last_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_last_valid_q <= 1'b0;
      res_last_tag_q   <= '0;
    end else begin
      res_last_valid_q <= res_valid_i;
      res_last_tag_q   <= res_tag_i;
    end
  end

  free_finished_a :
  assert property (@(posedge clk_i) !rst_ni || !free_valid || (owned_q[free_tag] && finished_q[free_tag]));

  // Every finished hit leaves: the oldest finished hit of a warp waits a bounded time while the
  // texture unit is ready
  for (genvar w = 0; w < NumWarps; w++) begin : gen_warp
    logic oldest_done;
    logic [WaitW-1:0] wait_q;

    assign oldest_done = appended_q[w] != returned_q[w] && seq_done_q[w][returned_q[w]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!oldest_done || !rsp_ready_i || (pop && rsp_warp == WarpIdxW'(w))) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    retire_wait_a :
    assert property (@(posedge clk_i) !rst_ni || 32'(wait_q) <= RetireWaitMax);
    retire_wait_c :
    cover property (@(posedge clk_i) rst_ni && 32'(wait_q) == RetireWaitMax);
  end

  // Invariants for the induction
  // They tie the reorder buffer's registers, the warp lists inside it, the RAM rows and the
  // output queue, read by hierarchical name, to the shadow, so that the proof closes by
  // k-induction. The shadow adds the tags still listed and the picks of each warp.
  localparam int unsigned OutDepth = 3;
  localparam int unsigned ResultW = result_row_w(Cfg);

  logic [NumTags-1:0] listed_q;
  seq_t picked_q[NumWarps];
  logic [WarpIdxW-1:0] pick_warp;

  assign pick_warp = WarpIdxW'(u_dut.pick_warp);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      for (int unsigned w = 0; w < NumWarps; w++) begin
        picked_q[w] <= '0;
      end
    end else begin
      if (u_dut.pick_valid) begin
        listed_q[u_dut.pick_tag] <= 1'b0;
        picked_q[pick_warp] <= picked_q[pick_warp] + 1'b1;
      end
      if (append_valid_i) begin
        listed_q[append_tag_i] <= 1'b1;
      end
    end
  end

  // Warp lists, as in their own proof
  krl_warp_lists_invariants #(
      .Cfg (Cfg),
      .SeqW(SeqW)
  ) u_lists_invariants (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .next_i             (u_dut.u_lists.next_q),
      .linked_i           (u_dut.u_lists.linked_q),
      .next_done_i        (u_dut.u_lists.next_done_q),
      .head_i             (u_dut.u_lists.head_q),
      .second_i           (u_dut.u_lists.second_q),
      .tail_i             (u_dut.u_lists.tail_q),
      .busy_i             (u_dut.u_lists.busy_q),
      .head_done_i        (u_dut.u_lists.head_done_q),
      .second_valid_i     (u_dut.u_lists.second_valid_q),
      .second_done_i      (u_dut.u_lists.second_done_q),
      .refill_valid_i     (u_dut.u_lists.refill_valid_q),
      .refill_warp_i      (u_dut.u_lists.refill_warp_q),
      .refill_old_i       (u_dut.u_lists.refill_old_q),
      .refill_head_valid_i(u_dut.u_lists.refill_head_valid_q),
      .refill_head_i      (u_dut.u_lists.refill_head_q),
      .rr_ptr_i           (u_dut.u_lists.rr_ptr_q),
      .listed_i           (listed_q),
      .finished_i         (finished_q),
      .tag_warp_i         (tag_warp_q),
      .tag_seq_i          (tag_seq_q),
      .appended_i         (appended_q),
      .picked_i           (picked_q)
  );

  // Tags between pick and return
  logic [NumTags-1:0] read_vec;
  logic [TagW-1:0] read_tag;
  logic [WarpIdxW-1:0] read_warp;
  krl_result_t read_result;

  assign read_tag = u_dut.read_tag_q;
  assign read_warp = WarpIdxW'(u_dut.read_warp_q);
  assign read_result = result_row_unpack(
      Cfg, ResultRowMaxW'(u_dut.bypass_q ? u_dut.res_hold_q : u_dut.result_rd)
  );

  always_comb begin
    read_vec = '0;
    read_vec[read_tag] = u_dut.read_valid_q;
  end

  owned_a :
  assert property (@(posedge clk_i) !rst_ni ||
    (owned_q == (listed_q | read_vec) && (listed_q & read_vec) == '0));
  bypass_a :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.bypass_q || u_dut.read_valid_q);
  read_a :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.read_valid_q ||
    (32'(u_dut.read_warp_q) < NumWarps && finished_q[read_tag] &&
     tag_warp_q[read_tag] == read_warp && tag_seq_q[read_tag] == picked_q[read_warp] - 1'b1 &&
     u_dut.lane_row_rd == LaneRowW'(LaneW'(tag_seq_q[read_tag])) &&
     read_result.lod == LodW'({read_warp, tag_seq_q[read_tag]})));

  logic [LaneRowW-1:0] lane_row  [NumTags];
  logic [ ResultW-1:0] result_row[NumTags];

  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      lane_row[t]   = u_dut.u_lane_ram.u_ram.gen_flops.mem_q[t];
      result_row[t] = u_dut.u_result_ram.u_ram.gen_flops.mem_q[t];
    end
  end

  for (genvar t = 0; t < NumTags; t++) begin : gen_tag_rows
    krl_result_t stored;

    assign stored = result_row_unpack(Cfg, ResultRowMaxW'(result_row[t]));

    lane_row_a :
    assert property (@(posedge clk_i) !rst_ni || !owned_q[t] ||
      lane_row[t] == LaneW'(tag_seq_q[t]));
    result_row_a :
    assert property (@(posedge clk_i) !rst_ni || !owned_q[t] || !finished_q[t] ||
      stored.lod == LodW'({tag_warp_q[t], tag_seq_q[t]}));
    done_flag_a :
    assert property (@(posedge clk_i) !rst_ni || !listed_q[t] ||
      seq_done_q[tag_warp_q[t]][tag_seq_q[t]] == finished_q[t]);
  end

  // Output queue, in queue order
  krl_hit_rsp_t out_entry[OutDepth];
  logic [OutDepth-1:0] out_listed;
  seq_t out_prior[OutDepth];
  seq_t in_pipe[NumWarps];

  always_comb begin
    for (int unsigned j = 0; j < OutDepth; j++) begin
      int unsigned slot;
      slot = 32'(u_dut.u_out_queue.rd_ptr_q) + j;
      if (slot >= OutDepth) begin
        slot = slot - OutDepth;
      end
      out_entry[j]  = u_dut.u_out_queue.mem_q[slot];
      out_listed[j] = j < 32'(u_dut.u_out_queue.count_q);
    end
    for (int unsigned w = 0; w < NumWarps; w++) begin
      in_pipe[w] = seq_t'(u_dut.read_valid_q && read_warp == WarpIdxW'(w));
    end
    for (int unsigned j = 0; j < OutDepth; j++) begin
      out_prior[j] = '0;
      for (int unsigned i = 0; i < j; i++) begin
        if (out_listed[i] && out_entry[i].warp == out_entry[j].warp) begin
          out_prior[j] += 1'b1;
        end
      end
      if (out_listed[j]) begin
        in_pipe[WarpIdxW'(out_entry[j].warp)] += 1'b1;
      end
    end
  end

  out_count_a :
  assert property (@(posedge clk_i) !rst_ni ||
    (32'(u_dut.u_out_queue.rd_ptr_q) < OutDepth && 32'(u_dut.u_out_queue.count_q) <= OutDepth &&
     32'(u_dut.used_q) == 32'(u_dut.u_out_queue.count_q) + 32'(u_dut.read_valid_q) &&
     32'(u_dut.u_out_queue.wr_ptr_q) ==
       (32'(u_dut.u_out_queue.rd_ptr_q) + 32'(u_dut.u_out_queue.count_q)) % OutDepth));

  for (genvar j = 0; j < OutDepth; j++) begin : gen_out_state
    logic [WarpIdxW-1:0] warp;

    assign warp = WarpIdxW'(out_entry[j].warp);

    out_entry_a :
    assert property (@(posedge clk_i) !rst_ni || !out_listed[j] ||
      (32'(out_entry[j].warp) < NumWarps &&
       out_entry[j].lane == LaneW'(seq_t'(returned_q[warp] + out_prior[j])) &&
       out_entry[j].lod == LodW'({warp, out_entry[j].lane[SeqW-1:0]})));
  end

  // The round-robin pointer sits after the warp of the youngest hit between pick and return
  logic youngest_valid;
  logic [WarpIdxW-1:0] youngest_warp;

  always_comb begin
    youngest_valid = u_dut.read_valid_q || u_dut.u_out_queue.count_q != '0;
    youngest_warp  = read_warp;
    for (int unsigned j = 0; j < OutDepth; j++) begin
      if (!u_dut.read_valid_q && 32'(j) + 1 == 32'(u_dut.u_out_queue.count_q)) begin
        youngest_warp = WarpIdxW'(out_entry[j].warp);
      end
    end
  end

  rr_youngest_a :
  assert property (@(posedge clk_i) !rst_ni || !youngest_valid ||
    32'(u_dut.u_lists.rr_ptr_q) == (32'(youngest_warp) + 1) % NumWarps);

  for (genvar w = 0; w < NumWarps; w++) begin : gen_warp_pipe
    seq_t returning;
    seq_t pending;

    assign returning = picked_q[w] - returned_q[w];
    assign pending   = appended_q[w] - returned_q[w];

    in_pipe_a :
    assert property (@(posedge clk_i) !rst_ni || returning == in_pipe[w]);

    // Cycles the oldest hit can still wait, from its place: the output queue position, the read
    // stage, or the head of its list behind a full queue and the round-robin pointer
    int unsigned distance;
    int unsigned remaining;

    assign distance = (32'(u_dut.u_lists.rr_ptr_q) <= w) ? w - 32'(u_dut.u_lists.rr_ptr_q) :
        w + NumWarps - 32'(u_dut.u_lists.rr_ptr_q);

    always_comb begin
      remaining = distance + 2 + (32'(u_dut.used_q) == OutDepth ? 1 : 0);
      if (u_dut.read_valid_q && read_warp == WarpIdxW'(w)) begin
        remaining = u_dut.u_out_queue.count_q == '0 ? 1 : 32'(u_dut.u_out_queue.count_q);
      end
      for (int j = OutDepth - 1; j >= 0; j--) begin
        if (out_listed[j] && out_entry[j].warp == WarpW'(w)) begin
          remaining = j;
        end
      end
    end

    retire_progress_a :
    assert property (@(posedge clk_i) !rst_ni || (gen_warp[w].oldest_done ?
      32'(gen_warp[w].wait_q) + remaining <= RetireWaitMax : gen_warp[w].wait_q == '0));

    for (genvar s = 0; s < NumSeq; s++) begin : gen_seq
      seq_t offset;

      assign offset = seq_t'(s) - returned_q[w];

      seq_done_a :
      assert property (@(posedge clk_i) !rst_ni ||
        (offset < returning ? seq_done_q[w][s] : (offset < pending || !seq_done_q[w][s])));
    end
  end

  // Reachability
  all_tags_c :
  cover property (@(posedge clk_i) rst_ni && owned_q == '1 && pop);
  result_cycle_free_c :
  cover property (@(posedge clk_i) rst_ni && free_valid && res_last_valid_q && res_last_tag_q == free_tag);

endmodule
