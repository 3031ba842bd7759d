// Leading-zero count as a balanced tree
module krl_fp_lzc #(
    parameter  int unsigned Width  = 32,
    localparam int unsigned CountW = $clog2(Width + 1)
) (
    input  logic [ Width-1:0] in_i,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned Levels = $clog2(Width);
  localparam int unsigned Padded = 1 << Levels;
  localparam int unsigned NodeW = Levels + 1;

  if (Width < 2) begin : g_bad_width
    $error("krl_fp_lzc needs at least two bits");
  end

  // Pad below with ones so that a zero input counts exactly Width.
  logic [Padded-1:0] padded;
  logic              zero   [Levels+1][Padded];
  logic [ NodeW-1:0] count  [Levels+1][Padded];

  always_comb begin
    padded = '1;
    padded[Padded-1-:Width] = in_i;
    for (int l = 0; l <= Levels; l++) begin
      for (int n = 0; n < Padded; n++) begin
        zero[l][n]  = 1'b0;
        count[l][n] = '0;
      end
    end

    for (int n = 0; n < Padded; n++) begin
      zero[0][n] = ~padded[n];
    end

    // Node n of level l covers children 2n+1 (upper) and 2n (lower)
    for (int l = 1; l <= Levels; l++) begin
      for (int n = 0; n < (Padded >> l); n++) begin
        zero[l][n] = zero[l-1][2*n+1] & zero[l-1][2*n];
        if (zero[l-1][2*n+1]) begin
          count[l][n] = count[l-1][2*n];
          count[l][n][l-1] = 1'b1;
        end else begin
          count[l][n] = count[l-1][2*n+1];
        end
      end
    end
  end

  assign count_o = zero[Levels][0] ? CountW'(Width) : CountW'(count[Levels][0]);

endmodule
