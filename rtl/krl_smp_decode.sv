// Channel codes of one texel by format
module krl_smp_decode
  import krl_smp_pkg::*;
#(
    localparam int unsigned ColorChannels = NumChannels - 1
) (
    input  logic            [       TexelW-1:0]              texel_i,
    input  logic                                             border_i,
    input  krl_smp_format_e                                  format_i,
    output logic            [ColorChannels-1:0][LinearW-1:0] color_o,
    output logic            [       UnormW-1:0]              alpha_o
);

  localparam logic [UnormW-1:0] UnormOne = '1;

  logic [  NumChannels-1:0][ UnormW-1:0] bytes;
  logic [ColorChannels-1:0][LinearW-1:0] linear;

  assign bytes = texel_i;

  // sRGB to linear
  for (genvar ch = 0; ch < ColorChannels; ch++) begin : g_srgb
    krl_smp_srgb_table u_table (
        .code_i  (bytes[ch]),
        .linear_o(linear[ch])
    );
  end

  // Codes by format
  always_comb begin
    color_o = '0;
    alpha_o = UnormOne;
    unique case (format_i)
      KrlSmpR8: begin
        color_o[0] = LinearW'(bytes[0]);
      end
      KrlSmpRg8: begin
        color_o[0] = LinearW'(bytes[0]);
        color_o[1] = LinearW'(bytes[1]);
      end
      KrlSmpRgba8: begin
        for (int ch = 0; ch < ColorChannels; ch++) begin
          color_o[ch] = LinearW'(bytes[ch]);
        end
        alpha_o = bytes[ColorChannels];
      end
      default: begin
        color_o = linear;
        alpha_o = bytes[ColorChannels];
      end
    endcase

    if (border_i) begin
      color_o = '0;
      alpha_o = '0;
    end
  end

endmodule
