// Synchronous first-word-fall-through FIFO on flops
module krl_fifo #(
    parameter int unsigned Depth = 4,
    parameter type data_t = logic,
    localparam int unsigned PtrW = Depth > 1 ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic  clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic  push_i,
    input  data_t data_i,
    output logic  full_o,
    input  logic  pop_i,
    output data_t data_o,
    output logic  empty_o
);

  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  data_t mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  assign full_o  = count_q == CountW'(Depth);
  assign empty_o = count_q == '0;
  assign push    = push_i && !full_o;
  assign pop     = pop_i && !empty_o;
  assign data_o  = mem_q[rd_ptr_q];

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q == LastPtr ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q == LastPtr ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);
  underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o);
  count_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth);

  // Pointers
  int unsigned wr_expected;

  assign wr_expected = 32'(rd_ptr_q) + 32'(count_q) >= Depth ?
      32'(rd_ptr_q) + 32'(count_q) - Depth : 32'(rd_ptr_q) + 32'(count_q);

  pointers_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(rd_ptr_q) < Depth && 32'(wr_ptr_q) == wr_expected);
`endif

endmodule
