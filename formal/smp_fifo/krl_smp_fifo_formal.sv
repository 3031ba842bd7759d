// Quad FIFO proof harness, around the data unit
module krl_smp_fifo_formal
  import krl_pkg::*;
  import krl_smp_pkg::*;
  import krl_smp_formal_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgFormal,
    localparam int unsigned RowW = $clog2(Cfg.num_lines),
    localparam int unsigned BankRowW = RowW - BankW
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               entry_push_i,
    input krl_smp_quad_entry_t                entry_i,
    input logic                [NumBanks-1:0] fill_push_i,
    input logic                               done_i,
    input logic                [    RowW-1:0] done_row_i,
    input logic                               done_error_i,
    input logic                               credit_i
);

  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned QuadDepth = Cfg.quad_depth;
  localparam int unsigned RspDepth = Cfg.rsp_depth;
  // Queued quads, the read stage and the output register
  localparam int unsigned InFlight = QuadDepth + 2;
  localparam int unsigned SlotW = $clog2(InFlight);
  localparam int unsigned CountW = $clog2(InFlight + 1);
  localparam int unsigned OwedW = $clog2(RspDepth + 1);

  // Fill side: every allocation comes with the quad that takes it, and a line is done once
  krl_smp_fill_req_t [NumBanks-1:0] fill_req;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      fill_req[b] = '0;
      fill_req[b].line = entry_i.line[b];
    end
  end

  logic entry_full;
  logic [NumBanks-1:0] release_valid;
  logic [NumBanks-1:0][LineW-1:0] release_line;
  logic out_valid;
  krl_smp_texels_t out;

  krl_smp_data #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_push_i   (entry_push_i),
      .entry_i        (entry_i),
      .entry_full_o   (entry_full),
      .wr_en_i        (done_i),
      .wr_line_i      (LineW'(done_row_i)),
      .wr_half_i      (1'b1),
      .wr_data_i      ('0),
      .done_i         (done_i),
      .done_line_i    (LineW'(done_row_i)),
      .done_error_i   (done_error_i),
      .fill_push_i    (fill_push_i),
      .fill_req_i     (fill_req),
      .release_valid_o(release_valid),
      .release_line_o (release_line),
      .out_valid_o    (out_valid),
      .out_o          (out),
      .credit_i       (credit_i)
  );

  // Reset first
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Shadow of the quads in flight, oldest first, and of the lines
  krl_smp_quad_entry_t quad_q[InFlight];
  logic [CountW-1:0] count_q;
  logic [NumLines-1:0] pending_q;
  logic [NumLines-1:0] owned_q;
  logic [OwedW-1:0] owed_q;
  logic [NumBanks-1:0] release_valid_q;
  logic [NumBanks-1:0][LineW-1:0] release_line_q;
  krl_smp_quad_entry_t oldest;
  logic [CountW-1:0] tail;

  assign oldest = quad_q[0];
  assign tail   = count_q - CountW'(out_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q         <= '0;
      pending_q       <= '0;
      owned_q         <= '0;
      owed_q          <= '0;
      release_valid_q <= '0;
      release_line_q  <= '0;
      for (int unsigned j = 0; j < InFlight; j++) begin
        quad_q[j] <= '0;
      end
    end else begin
      release_valid_q <= release_valid;
      release_line_q  <= release_line;
      if (out_valid) begin
        for (int unsigned j = 0; j + 1 < InFlight; j++) begin
          quad_q[j] <= quad_q[j+1];
        end
      end
      if (entry_push_i) begin
        quad_q[tail] <= entry_i;
      end
      count_q <= count_q + CountW'(entry_push_i) - CountW'(out_valid);
      owed_q  <= owed_q + OwedW'(out_valid && out.tag.last) - OwedW'(credit_i);
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (fill_push_i[b]) begin
          pending_q[RowW'(entry_i.line[b])] <= 1'b1;
          owned_q[RowW'(entry_i.line[b])]   <= 1'b1;
        end
      end
      if (done_i) begin
        pending_q[done_row_i] <= 1'b0;
      end
    end
  end

  // Lines that quads hold until their release
  logic [NumLines-1:0] held_lines;

  always_comb begin
    held_lines = '0;
    for (int unsigned j = 0; j < InFlight; j++) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (j >= 32'(out_valid) && j < 32'(count_q) && quad_q[j].line_valid[b]) begin
          held_lines[RowW'(quad_q[j].line[b])] = 1'b1;
        end
      end
    end
  end

  // Tag and fill rules
  push_room_m :
  assume property (@(posedge clk_i) !entry_push_i || !entry_full);
  credit_owed_m :
  assume property (@(posedge clk_i) !credit_i || owed_q != '0);
  done_pending_m :
  assume property (@(posedge clk_i) !done_i || pending_q[done_row_i]);

  for (genvar b = 0; b < NumBanks; b++) begin : gen_line_rules
    logic [RowW-1:0] row;

    assign row = RowW'(entry_i.line[b]);

    entry_line_m :
    assume property (@(posedge clk_i) !entry_push_i || !entry_i.line_valid[b] ||
      (entry_i.line[b] >> RowW == '0 && row[RowW-1-:BankW] == BankW'(b) &&
       (owned_q[row] || fill_push_i[b])));
    fill_with_entry_m :
    assume property (@(posedge clk_i) !fill_push_i[b] ||
      (entry_push_i && entry_i.line_valid[b] && !held_lines[row] && !pending_q[row]));
  end

  // Quads leave in push order, each exactly once, with their fields, and drop the references
  // of their own lines a clock before they reach the filter
  logic [NumBanks-1:0] oldest_lines_match;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      oldest_lines_match[b] = !oldest.line_valid[b] || release_line_q[b] == oldest.line[b];
    end
  end

  out_pushed_a :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || count_q != '0);
  out_order_a :
  assert property (@(posedge clk_i) !rst_ni || !out_valid ||
    (out.tag.id == oldest.tag.id && out.tag.first == oldest.tag.first &&
     out.tag.last == oldest.tag.last && out.tag.level_weight == oldest.tag.level_weight &&
     out.tag.probes_log2 == oldest.tag.probes_log2 && out.tag.format == oldest.tag.format &&
     out.border == oldest.texels.border && out.frac_u == oldest.texels.frac_u &&
     out.frac_v == oldest.texels.frac_v));
  out_status_a :
  assert property (@(posedge clk_i) !rst_ni || !out_valid ||
    out.tag.status == oldest.tag.status ||
    (out.tag.status == KrlSmpStFetch && oldest.tag.status == KrlSmpStOk));
  release_order_a :
  assert property (@(posedge clk_i) !rst_ni || !out_valid ||
    (release_valid_q == oldest.line_valid && oldest_lines_match == '1));
  release_quad_a :
  assert property (@(posedge clk_i) !rst_ni || release_valid_q == '0 || out_valid);
  full_a :
  assert property (@(posedge clk_i) !rst_ni || !entry_full || 32'(count_q) >= QuadDepth);
  in_flight_a :
  assert property (@(posedge clk_i) !rst_ni || 32'(count_q) <= InFlight);

  // Progress: once every line of the oldest quad has been present for a clock and it has a
  // response slot if it needs one, it reaches the filter within ProgressMax cycles
  localparam int unsigned ProgressMax = 2;
  localparam int unsigned WaitW = 3;

  logic done_seen_q;
  logic [RowW-1:0] done_seen_row_q;
  logic [NumLines-1:0] present_q;
  logic oldest_ready;
  logic [WaitW-1:0] wait_q;

  always_comb begin
    oldest_ready = count_q != '0 && (!oldest.tag.last || 32'(owed_q) < RspDepth);
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (oldest.line_valid[b] && !present_q[RowW'(oldest.line[b])]) begin
        oldest_ready = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_seen_q     <= 1'b0;
      done_seen_row_q <= '0;
      present_q       <= '0;
      wait_q          <= '0;
    end else begin
      done_seen_q     <= done_i;
      done_seen_row_q <= done_row_i;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (fill_push_i[b]) begin
          present_q[RowW'(entry_i.line[b])] <= 1'b0;
        end
      end
      if (done_seen_q) begin
        present_q[done_seen_row_q] <= 1'b1;
      end
      wait_q <= oldest_ready && !out_valid ? wait_q + 1'b1 : '0;
    end
  end

  progress_a :
  assert property (@(posedge clk_i) !rst_ni || 32'(wait_q) <= ProgressMax);

  // Invariants for the induction
  // They place every quad of the shadow, in order, in the output register, the read stage, the
  // head, the staged RAM output or a RAM row, read by hierarchical name, so that the proof
  // closes by k-induction.
  localparam int unsigned QuadPtrW = $clog2(QuadDepth);

  logic [CountW-1:0] at_read;
  logic [CountW-1:0] at_head;
  logic [CountW-1:0] at_staged;
  logic [CountW-1:0] at_ram;
  krl_smp_quad_entry_t read_quad;
  krl_smp_quad_entry_t head_quad;
  krl_smp_quad_entry_t staged_quad;
  krl_smp_quad_entry_t ram_row[QuadDepth];
  logic [NumBanks-1:0] read_lines_match;

  assign at_read   = CountW'(out_valid);
  assign at_head   = at_read + CountW'(u_dut.read_valid_q);
  assign at_staged = at_head + CountW'(u_dut.head_valid_q);
  assign at_ram    = at_staged + CountW'(u_dut.staged_valid_q);
  assign read_quad = quad_q[at_read];
  assign head_quad = quad_q[at_head];
  assign staged_quad = quad_q[at_staged];

  always_comb begin
    for (int unsigned j = 0; j < QuadDepth; j++) begin
      ram_row[j] = u_dut.u_quad_ram.u_ram.gen_flops.mem_q[QuadPtrW'(
          u_dut.ram_rd_ptr_q + QuadPtrW'(j)
      )];
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      read_lines_match[b] = !read_quad.line_valid[b] ||
          u_dut.release_line_o[b] == read_quad.line[b];
    end
  end

  count_a :
  assert property (@(posedge clk_i) !rst_ni ||
    (32'(count_q) == 32'(at_ram) + 32'(u_dut.ram_count_q) &&
     32'(u_dut.ram_count_q) <= QuadDepth && 32'(u_dut.held_q) <= QuadDepth &&
     32'(u_dut.held_q) ==
       32'(u_dut.ram_count_q) + 32'(u_dut.staged_valid_q) + 32'(u_dut.head_valid_q) &&
     u_dut.ram_wr_ptr_q == QuadPtrW'(u_dut.ram_rd_ptr_q + QuadPtrW'(u_dut.ram_count_q))));
  read_stage_a :
  assert property (@(posedge clk_i) !rst_ni ||
    (u_dut.read_valid_q ?
      (u_dut.read_q.tag.id == read_quad.tag.id && u_dut.read_q.tag.first == read_quad.tag.first &&
       u_dut.read_q.tag.last == read_quad.tag.last &&
       u_dut.read_q.tag.level_weight == read_quad.tag.level_weight &&
       u_dut.read_q.tag.probes_log2 == read_quad.tag.probes_log2 &&
       u_dut.read_q.tag.format == read_quad.tag.format &&
       (u_dut.read_q.tag.status == read_quad.tag.status ||
        (u_dut.read_q.tag.status == KrlSmpStFetch && read_quad.tag.status == KrlSmpStOk)) &&
       u_dut.read_q.border == read_quad.texels.border &&
       u_dut.read_q.frac_u == read_quad.texels.frac_u &&
       u_dut.read_q.frac_v == read_quad.texels.frac_v &&
       release_valid == read_quad.line_valid && read_lines_match == '1) :
      release_valid == '0));
  head_a :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.head_valid_q || u_dut.head_q == head_quad);
  staged_a :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.staged_valid_q ||
    u_dut.staged_entry == staged_quad);

  for (genvar j = 0; j < QuadDepth; j++) begin : gen_ram_rows
    ram_row_a :
    assert property (@(posedge clk_i) !rst_ni || 32'(j) >= 32'(u_dut.ram_count_q) ||
      ram_row[j] == quad_q[at_ram+CountW'(j)]);
  end

  // Present bits, credits, and the cycles the oldest quad can still wait from where it is
  int unsigned remaining;

  always_comb begin
    if (out_valid) begin
      remaining = 0;
    end else if (u_dut.read_valid_q) begin
      remaining = 1;
    end else begin
      remaining = 2;
    end
  end

  // With the output register and the read stage empty, the oldest quad is at the head. The head
  // is empty behind a full staged register only while the quad that left it is in the read
  // stage, and the RAM holds quads with the staged register empty only behind a full head.
  refill_a :
  assert property (@(posedge clk_i) !rst_ni ||
    ((!u_dut.staged_valid_q || u_dut.head_valid_q || u_dut.read_valid_q) &&
     (u_dut.ram_count_q == '0 || u_dut.staged_valid_q || u_dut.head_valid_q)));
  oldest_head_a :
  assert property (@(posedge clk_i) !rst_ni || count_q == '0 || out_valid || u_dut.read_valid_q ||
    u_dut.head_valid_q);
  present_a :
  assert property (@(posedge clk_i) !rst_ni ||
    (u_dut.present_q == present_q && u_dut.done_q == done_seen_q &&
     (!done_seen_q || RowW'(u_dut.done_line_q) == done_seen_row_q)));
  credits_a :
  assert property (@(posedge clk_i) !rst_ni ||
    32'(u_dut.credits_q) + 32'(owed_q) + 32'(u_dut.read_valid_q && u_dut.read_q.tag.last) +
      32'(out_valid && out.tag.last) == RspDepth);
  progress_wait_a :
  assert property (@(posedge clk_i) !rst_ni ||
    (oldest_ready ? 32'(wait_q) + remaining <= ProgressMax : 32'(wait_q) <= ProgressMax));

  // Reachability
  full_out_c :
  cover property (@(posedge clk_i)
    rst_ni && entry_full && out_valid && 32'(count_q) == QuadDepth + 1);
  pending_head_c :
  cover property (@(posedge clk_i)
    rst_ni && entry_full && pending_q != '0 && release_valid_q != '0);
  error_c :
  cover property (@(posedge clk_i) rst_ni && out_valid && out.tag.status == KrlSmpStFetch);
  progress_c :
  cover property (@(posedge clk_i) rst_ni && 32'(wait_q) == ProgressMax);
  credit_wait_c :
  cover property (@(posedge clk_i) rst_ni && owed_q == OwedW'(RspDepth) && entry_full);

endmodule
