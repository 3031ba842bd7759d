// One-read one-write RAM wrapper with a write mask of equal lanes
//
// Each mask bit enables one lane of Width / MaskW bits in the written row. Arrays over 4,096 bits
// are tiled from the ASAP7 fakeregfile macros in 64-bit columns, with the lane mask spread over
// the macros' bit mask, and smaller arrays are flops. Both forms read with one cycle of latency,
// hold the read data until the next read, and return the old data for a row written in the same
// cycle. Defining KRL_RAM_FORCE_FLOPS builds every instance from flops.
module krl_ram_1r1w_mask #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 512,
    parameter  int unsigned MaskW = 16,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic [MaskW-1:0] wr_mask_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  localparam int unsigned LaneW = Width / MaskW;
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroDepthSmall = 64;
  localparam int unsigned MacroDepthLarge = 128;

`ifdef KRL_RAM_FORCE_FLOPS
  localparam bit ForceFlops = 1'b1;
`else
  localparam bit ForceFlops = 1'b0;
`endif

  localparam bit UseMacro = !ForceFlops && Depth * Width > FlopMaxBits;

  if (LaneW * MaskW != Width) begin : gen_bad_mask
    $error("krl_ram_1r1w_mask: Width must be a multiple of MaskW");
  end

  // Lane mask spread to bits
  logic [Width-1:0] wr_bit_mask;

  always_comb begin
    for (int unsigned lane = 0; lane < MaskW; lane++) begin
      wr_bit_mask[lane*LaneW+:LaneW] = {LaneW{wr_mask_i[lane]}};
    end
  end

  if (UseMacro) begin : gen_macro
    localparam int unsigned MacroDepth = Depth <= MacroDepthSmall ? MacroDepthSmall : MacroDepthLarge;
    localparam int unsigned RowW = $clog2(MacroDepth);
    localparam int unsigned NumCols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned NumBanks = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned BankW = NumBanks > 1 ? $clog2(NumBanks) : 1;
    localparam int unsigned PadWidth = NumCols * MacroWidth;

    logic [RowW-1:0] wr_row;
    logic [RowW-1:0] rd_row;
    logic [BankW-1:0] wr_bank;
    logic [BankW-1:0] rd_bank;
    logic [BankW-1:0] rd_bank_q;
    logic [PadWidth-1:0] wr_data_pad;
    logic [PadWidth-1:0] wr_mask_pad;
    logic [NumBanks-1:0][PadWidth-1:0] bank_rd_data;

    assign wr_row = RowW'(wr_addr_i);
    assign rd_row = RowW'(rd_addr_i);
    assign wr_data_pad = PadWidth'(wr_data_i);
    assign wr_mask_pad = PadWidth'(wr_bit_mask);

    // Bank select
    if (NumBanks > 1) begin : gen_banks
      assign wr_bank = BankW'(wr_addr_i >> RowW);
      assign rd_bank = BankW'(rd_addr_i >> RowW);
    end else begin : gen_one_bank
      assign wr_bank = '0;
      assign rd_bank = '0;
    end

    // The select of the last read holds the output mux until the next read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_bank_q <= '0;
      end else if (rd_en_i) begin
        rd_bank_q <= rd_bank;
      end
    end

    for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
      logic bank_wr_en;
      logic bank_rd_en;

      assign bank_wr_en = wr_en_i && (wr_bank == BankW'(bank));
      assign bank_rd_en = rd_en_i && (rd_bank == BankW'(bank));

      for (genvar col = 0; col < NumCols; col++) begin : gen_col
        if (MacroDepth == MacroDepthSmall) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_rd_en),
              .raddr_in (rd_row),
              .rdata_out(bank_rd_data[bank][col*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (bank_wr_en),
              .waddr_in (wr_row),
              .wdata_in (wr_data_pad[col*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask_pad[col*MacroWidth+:MacroWidth])
          );
        end else begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_rd_en),
              .raddr_in (rd_row),
              .rdata_out(bank_rd_data[bank][col*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (bank_wr_en),
              .waddr_in (wr_row),
              .wdata_in (wr_data_pad[col*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask_pad[col*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    assign rd_data_o = bank_rd_data[rd_bank_q][Width-1:0];

  end else begin : gen_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_bit_mask) | (wr_data_i & wr_bit_mask);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_data_o <= '0;
      end else if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  wr_addr_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> 32'(wr_addr_i) < Depth);
  rd_addr_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> 32'(rd_addr_i) < Depth);
  wr_mask_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> !$isunknown(wr_mask_i));
`endif

endmodule
