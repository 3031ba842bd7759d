// One-read one-write RAM wrapper
//
// Reads have one cycle of latency, hold their data until the next read, and return the old data
// for a row written in the same cycle. This is the masked wrapper with every write covering the
// whole row, so both map to the ASAP7 register-file macros above 4,096 bits and to flops below.
module krl_ram_1r1w #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  localparam int unsigned WholeRow = 1;

  krl_ram_1r1w_mask #(
      .Depth(Depth),
      .Width(Width),
      .MaskW(WholeRow)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_addr_i),
      .wr_data_i(wr_data_i),
      .wr_mask_i(1'b1),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_data_o)
  );

endmodule
