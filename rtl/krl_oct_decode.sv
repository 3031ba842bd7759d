// Octahedral normal decode to an integer vector on the octahedron |x| + |y| + |z| = 32767
module krl_oct_decode
  import krl_pkg::*;
#(
    localparam int unsigned NumAxes = 3,
    localparam int unsigned MagW = OctW - 1
) (
    input  logic                         clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         valid_i,
    input  logic [ 2*OctW-1:0]           enc_i,
    output logic [NumAxes-1:0]           sign_o,
    output logic [NumAxes-1:0][MagW-1:0] mag_o
);

  localparam int unsigned SumW = MagW + 1;
  localparam logic [MagW-1:0] OctOne = '1;
  localparam int unsigned AxisX = 0;
  localparam int unsigned AxisY = 1;
  localparam int unsigned AxisZ = 2;

  // Magnitudes, with -32768 read as -32767
  function automatic logic [MagW-1:0] magnitude(logic signed [OctW-1:0] value);
    if (value == {1'b1, {(OctW - 1) {1'b0}}}) begin
      return OctOne;
    end
    return value[OctW-1] ? MagW'(-value) : value[MagW-1:0];
  endfunction

  logic [MagW-1:0] s1_abs_x_q, s1_abs_y_q;
  logic s1_sign_x_q, s1_sign_y_q;

  always_ff @(posedge clk_i) begin
    s1_abs_x_q  <= magnitude(enc_i[OctW-1:0]);
    s1_abs_y_q  <= magnitude(enc_i[2*OctW-1:OctW]);
    s1_sign_x_q <= enc_i[OctW-1];
    s1_sign_y_q <= enc_i[2*OctW-1];
  end

  // Fold the lower hemisphere
  logic [SumW-1:0] abs_sum;
  logic fold;

  assign abs_sum = SumW'(s1_abs_x_q) + SumW'(s1_abs_y_q);
  assign fold    = abs_sum > SumW'(OctOne);

  always_ff @(posedge clk_i) begin
    sign_o[AxisX] <= s1_sign_x_q;
    sign_o[AxisY] <= s1_sign_y_q;
    sign_o[AxisZ] <= fold;
    mag_o[AxisX]  <= fold ? OctOne - s1_abs_y_q : s1_abs_x_q;
    mag_o[AxisY]  <= fold ? OctOne - s1_abs_x_q : s1_abs_y_q;
    mag_o[AxisZ]  <= fold ? MagW'(abs_sum - SumW'(OctOne)) : MagW'(SumW'(OctOne) - abs_sum);
  end

`ifndef SYNTHESIS
  logic [1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid_i};
    end
  end

  on_octahedron_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[1] |-> SumW'(mag_o[AxisX]) + SumW'(mag_o[AxisY]) + SumW'(mag_o[AxisZ]) == SumW'(OctOne));
`endif

endmodule
