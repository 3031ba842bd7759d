// Read order checks of the line fill unit, bound into every krl_smp_fill
module krl_smp_fill_sva
  import krl_pkg::*;
  import krl_smp_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgDefault,
    localparam int unsigned ReadIdW = smp_read_id_w(Cfg)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic              [  NumBanks-1:0] fill_push_i,
    input krl_smp_fill_req_t [  NumBanks-1:0] fill_req_i,
    input logic                               arvalid_o,
    input logic                               arready_i,
    input logic              [   ReadIdW-1:0] arid_o,
    input logic              [Cfg.addr_w-1:0] araddr_o,
    input logic              [   AxiLenW-1:0] arlen_o,
    input logic              [  AxiSizeW-1:0] arsize_o,
    input logic              [ AxiBurstW-1:0] arburst_o,
    input logic                               rvalid_i,
    input logic                               rready_o,
    input logic              [   ReadIdW-1:0] rid_i,
    input logic              [  AxiRespW-1:0] rresp_i,
    input logic                               rlast_i,
    input logic                               wr_en_o,
    input logic              [     LineW-1:0] wr_line_o,
    input logic                               wr_half_o,
    input logic                               done_o,
    input logic              [     LineW-1:0] done_line_o,
    input logic                               done_error_o
);

  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned RowW = $clog2(NumLines);
  localparam int unsigned NumIds = Cfg.num_read_ids;
  localparam int unsigned MaxReads = Cfg.max_reads;
  localparam int unsigned KeptAddrW = Cfg.addr_w - LineBytesW;
  localparam int unsigned IdBits = $clog2(NumIds);

  typedef logic [KeptAddrW-1:0] line_addr_t;

  // A build with fewer than 128 lines leaves the slot's top bits at zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RowW-1:0] row(logic [LineW-1:0] line);
    return RowW'(line);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The line address of a request as it goes onto AR
  function automatic line_addr_t kept(logic [LineAddrW-1:0] addr);
    return addr[KeptAddrW-1:0];
  endfunction

  function automatic logic [ReadIdW-1:0] id_of(int unsigned line);
    return IdBits == 0 ? '0 : ReadIdW'(line % NumIds);
  endfunction

  // Lines requested and not done, lines not yet on AR, and the memory side's reads per ID in
  // AR order. A read is known by its ID and address, because two banks can hold one address.
  logic [NumLines-1:0] busy_q;
  logic [NumLines-1:0] queued_q;
  line_addr_t addr_q[NumLines];
  line_addr_t id_reads_q[NumIds][$];
  logic [NumIds-1:0] second_q;
  logic [NumIds-1:0] error_q;
  logic ar_fire;
  logic r_fire;
  logic r_error;
  line_addr_t ar_line;
  logic ar_known;
  int unsigned ar_slot;
  int unsigned outstanding;

  assign ar_fire = arvalid_o && arready_i;
  assign r_fire  = rvalid_i && rready_o;
  assign r_error = rresp_i == AxiRespSlverr || rresp_i == AxiRespDecerr;
  assign ar_line = araddr_o[LineBytesW+:KeptAddrW];

  always_comb begin
    ar_known = 1'b0;
    ar_slot  = 0;
    for (int unsigned l = 0; l < NumLines; l++) begin
      if (!ar_known && queued_q[l] && addr_q[l] == ar_line && id_of(l) == arid_o) begin
        ar_known = 1'b1;
        ar_slot  = l;
      end
    end
    outstanding = 0;
    for (int unsigned id = 0; id < NumIds; id++) begin
      outstanding += id_reads_q[id].size();
    end
  end

  // Expected bank write, a clock after its beat
  logic expect_valid_q;
  logic [ReadIdW-1:0] expect_id_q;
  line_addr_t expect_addr_q;
  logic expect_half_q;
  logic expect_last_q;
  logic expect_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= '0;
      queued_q       <= '0;
      second_q       <= '0;
      error_q        <= '0;
      expect_valid_q <= 1'b0;
      expect_id_q    <= '0;
      expect_addr_q  <= '0;
      expect_half_q  <= 1'b0;
      expect_last_q  <= 1'b0;
      expect_error_q <= 1'b0;
      for (int unsigned id = 0; id < NumIds; id++) begin
        id_reads_q[id].delete();
      end
    end else begin
      expect_valid_q <= r_fire;
      expect_id_q    <= rid_i;
      expect_half_q  <= second_q[rid_i];
      expect_last_q  <= rlast_i;
      expect_error_q <= r_error || (second_q[rid_i] && error_q[rid_i]);
      expect_addr_q  <= '0;
      if (r_fire && id_reads_q[rid_i].size() != 0) begin
        expect_addr_q <= id_reads_q[rid_i][0];
      end
      if (done_o && 32'(done_line_o) < NumLines) begin
        busy_q[row(done_line_o)] <= 1'b0;
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (fill_push_i[b] && 32'(fill_req_i[b].line) < NumLines) begin
          busy_q[row(fill_req_i[b].line)]   <= 1'b1;
          queued_q[row(fill_req_i[b].line)] <= 1'b1;
          addr_q[row(fill_req_i[b].line)]   <= kept(fill_req_i[b].addr);
        end
      end
      if (ar_fire) begin
        if (ar_known) begin
          queued_q[ar_slot] <= 1'b0;
        end
        id_reads_q[arid_o].push_back(ar_line);
      end
      if (r_fire) begin
        second_q[rid_i] <= !rlast_i;
        error_q[rid_i]  <= r_error;
        if (rlast_i && id_reads_q[rid_i].size() != 0) begin
          void'(id_reads_q[rid_i].pop_front());
        end
      end
    end
  end

  // Every read carries a queued line, on the ID of its slot, at most max_reads at a time
  ar_queued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> ar_known);
  ar_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_fire |-> id_reads_q[arid_o].size() < NumLines / NumIds);
  ar_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid_o |-> arlen_o == LineArLen && arsize_o == LineArSize && arburst_o == AxiBurstIncr &&
      araddr_o[LineBytesW-1:0] == '0);
  reads_max_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding + 32'(arvalid_o) <= MaxReads);

  // Memory side: beats only for reads outstanding, RLAST on the second
  r_outstanding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire |-> id_reads_q[rid_i].size() != 0 && rlast_i == second_q[rid_i]);

  // Every beat lands in the half of a busy line of its read's ID and address, in AR order per
  // ID, and the last reports the line done with the error of either beat. Where two queued lines
  // share an address and an ID, either may be the one on AR, so the write is not required to
  // find its line issued.
  write_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_o == expect_valid_q);
  write_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_en_o |-> 32'(wr_line_o) < NumLines && busy_q[row(
      wr_line_o
  )] && id_of(
      32'(wr_line_o)
  ) == expect_id_q && addr_q[row(
      wr_line_o
  )] == expect_addr_q && wr_half_o == expect_half_q);
  done_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o == (expect_valid_q && expect_last_q));
  done_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o |-> done_line_o == wr_line_o && done_error_o == expect_error_q);

endmodule

bind krl_smp_fill krl_smp_fill_sva #(.Cfg(Cfg)) u_fill_sva (.*);
