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

endmodule
