// Round-robin pick: lowest request at or above the pointer, else the lowest
module krl_rr_pick #(
    parameter  int unsigned Width  = 128,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] req_i,
    input  logic [IndexW-1:0] ptr_i,
    output logic              found_o,
    output logic [IndexW-1:0] index_o
);

  logic [Width-1:0] upper_req;
  logic upper_found;
  logic [IndexW-1:0] upper_index;
  logic all_found;
  logic [IndexW-1:0] all_index;

  always_comb begin
    for (int unsigned i = 0; i < Width; i++) begin
      upper_req[i] = req_i[i] && (IndexW'(i) >= ptr_i);
    end
  end

  krl_lowest_set #(
      .Width(Width)
  ) u_upper (
      .vec_i  (upper_req),
      .found_o(upper_found),
      .index_o(upper_index)
  );

  krl_lowest_set #(
      .Width(Width)
  ) u_all (
      .vec_i  (req_i),
      .found_o(all_found),
      .index_o(all_index)
  );

  assign found_o = all_found;
  assign index_o = upper_found ? upper_index : all_index;

  // Assertions
  // The pick has no clock, so its checks are deferred immediate assertions.
`ifndef SYNTHESIS
  logic [Width-1:0] from_ptr;
  logic [Width-1:0] below_index;
  logic             wrapped;

  assign from_ptr = {Width{1'b1}} << ptr_i;
  assign below_index = ~({Width{1'b1}} << index_o);
  assign wrapped = (req_i & from_ptr) == '0;

  found_a :
  assert final (found_o == |req_i);
  index_req_a :
  assert final (!found_o || (32'(index_o) < Width && req_i[index_o]));

  // No request is passed over between the pointer and the pick
  from_ptr_a :
  assert final (!found_o || wrapped ||
    (index_o >= ptr_i && (req_i & from_ptr & below_index) == '0));
  wrapped_a :
  assert final (!found_o || !wrapped || (req_i & below_index) == '0);
`endif

endmodule
