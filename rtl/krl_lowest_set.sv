// Index of the lowest set bit, or the highest with Highest set, as a balanced tree
module krl_lowest_set #(
    parameter  int unsigned Width   = 128,
    parameter  bit          Highest = 1'b0,
    localparam int unsigned IndexW  = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] vec_i,
    output logic              found_o,
    output logic [IndexW-1:0] index_o
);

  localparam int unsigned Leaves = 2 ** IndexW;
  // Child that wins when both halves have a set bit
  localparam int unsigned Preferred = Highest ? 1 : 0;

  // Heap order: node n has children 2n and 2n+1, leaves sit at Leaves + i
  logic [2*Leaves-1:1] node_found;
  logic [  IndexW-1:0] node_index [2*Leaves];

  always_comb begin
    node_index[0] = '0;
    for (int unsigned i = 0; i < Leaves; i++) begin
      node_found[Leaves+i] = (i < Width) ? vec_i[i] : 1'b0;
      node_index[Leaves+i] = IndexW'(i);
    end
    for (int unsigned n = Leaves - 1; n >= 1; n--) begin
      node_found[n] = node_found[2*n] | node_found[2*n+1];
      node_index[n] = node_found[2*n+Preferred] ? node_index[2*n+Preferred]
                                                : node_index[2*n+1-Preferred];
    end
  end

  assign found_o = node_found[1];
  assign index_o = node_index[1];

  // Assertions
  // The tree has no clock, so its checks are deferred immediate assertions.
`ifndef SYNTHESIS
  found_a :
  assert final (found_o == |vec_i);
  index_set_a :
  assert final (!found_o || (32'(index_o) < Width && vec_i[index_o]));

  if (Highest) begin : g_highest_checks
    logic [Width-1:0] above_index;
    assign above_index = {Width{1'b1}} << index_o << 1;
    none_above_a :
    assert final (!found_o || (vec_i & above_index) == '0);
  end else begin : g_lowest_checks
    logic [Width-1:0] below_index;
    assign below_index = ~({Width{1'b1}} << index_o);
    none_below_a :
    assert final (!found_o || (vec_i & below_index) == '0);
  end
`endif

endmodule
