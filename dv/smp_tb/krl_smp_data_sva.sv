// Quad FIFO order checks of the data unit, bound into every krl_smp_data
module krl_smp_data_sva
  import krl_smp_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgDefault
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          entry_push_i,
    input krl_smp_quad_entry_t                           entry_i,
    input logic                                          entry_full_o,
    input logic                                          done_i,
    input logic                [   LineW-1:0]            done_line_i,
    input logic                [NumBanks-1:0]            fill_push_i,
    input krl_smp_fill_req_t   [NumBanks-1:0]            fill_req_i,
    input logic                [NumBanks-1:0]            release_valid_o,
    input logic                [NumBanks-1:0][LineW-1:0] release_line_o,
    input logic                                          out_valid_o,
    input krl_smp_texels_t                               out_o,
    input logic                                          credit_i
);

  localparam int unsigned QuadDepth = Cfg.quad_depth;
  // Queued quads, the read stage and the output register
  localparam int unsigned InFlight = QuadDepth + 2;
  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned RowW = $clog2(NumLines);
  localparam int unsigned ProgressMax = 2;

  // A build with fewer than 128 lines leaves the slot's top bits at zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RowW-1:0] row(logic [LineW-1:0] line);
    return RowW'(line);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Quads pushed and not yet at the filter, oldest first
  krl_smp_quad_entry_t quads_q[$];
  krl_smp_quad_entry_t oldest;
  logic [NumBanks-1:0] release_valid_q;
  logic [NumBanks-1:0][LineW-1:0] release_line_q;
  logic [NumBanks-1:0] lines_match;

  assign oldest = quads_q.size() != 0 ? quads_q[0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quads_q.delete();
      release_valid_q <= '0;
      release_line_q  <= '0;
    end else begin
      release_valid_q <= release_valid_o;
      release_line_q  <= release_line_o;
      if (out_valid_o && quads_q.size() != 0) begin
        void'(quads_q.pop_front());
      end
      if (entry_push_i) begin
        quads_q.push_back(entry_i);
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      lines_match[b] = !oldest.line_valid[b] || release_line_q[b] == oldest.line[b];
    end
  end

  // Lines present for a clock after their fill ended, and responses owed to the filter
  logic done_seen_q;
  logic [LineW-1:0] done_seen_line_q;
  logic [NumLines-1:0] present_q;
  int unsigned owed_q;
  int unsigned wait_q;
  logic oldest_ready;

  always_comb begin
    oldest_ready = quads_q.size() != 0 && (!oldest.tag.last || owed_q < Cfg.rsp_depth);
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (oldest.line_valid[b] && !present_q[row(oldest.line[b])]) begin
        oldest_ready = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_seen_q      <= 1'b0;
      done_seen_line_q <= '0;
      present_q        <= '0;
      owed_q           <= 0;
      wait_q           <= 0;
    end else begin
      done_seen_q      <= done_i;
      done_seen_line_q <= done_line_i;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (fill_push_i[b]) begin
          present_q[row(fill_req_i[b].line)] <= 1'b0;
        end
      end
      if (done_seen_q) begin
        present_q[row(done_seen_line_q)] <= 1'b1;
      end
      owed_q <= owed_q + 32'(out_valid_o && out_o.tag.last) - 32'(credit_i);
      wait_q <= oldest_ready && !out_valid_o ? wait_q + 1 : 0;
    end
  end

  // Quads leave in push order, each exactly once, with their fields
  out_pushed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> quads_q.size() != 0);
  out_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> out_o.tag.id == oldest.tag.id && out_o.tag.first == oldest.tag.first &&
      out_o.tag.last == oldest.tag.last && out_o.tag.level_weight == oldest.tag.level_weight &&
      out_o.tag.probes_log2 == oldest.tag.probes_log2 && out_o.tag.format == oldest.tag.format &&
      out_o.border == oldest.texels.border && out_o.frac_u == oldest.texels.frac_u &&
      out_o.frac_v == oldest.texels.frac_v);
  out_status_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> out_o.tag.status == oldest.tag.status ||
      (out_o.tag.status == KrlSmpStFetch && oldest.tag.status == KrlSmpStOk));

  // A quad drops the references of its own lines a clock before it reaches the filter
  release_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> release_valid_q == oldest.line_valid && lines_match == '1);
  release_quad_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid_o != '0 |=> out_valid_o);

  // The FIFO reports full only when it holds quad_depth quads, and nothing more is held
  full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    entry_full_o |-> quads_q.size() >= QuadDepth);
  // Credits come back only for last quads that reached the filter, at the earliest in the cycle
  // they arrive
  credit_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_i |-> owed_q + 32'(out_valid_o && out_o.tag.last) != 0);

  // The oldest quad reaches the filter within ProgressMax cycles once its lines have been
  // present for a clock and it has a response slot if it needs one
  progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= ProgressMax);

  in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quads_q.size() <= InFlight);

endmodule

bind krl_smp_data krl_smp_data_sva #(.Cfg(Cfg)) u_data_sva (.*);
