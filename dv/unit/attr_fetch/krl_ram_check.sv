// Random check of one RAM wrapper instance against a behavioural array
module krl_ram_check #(
    parameter int unsigned Depth  = 16,
    parameter int unsigned Width  = 8,
    parameter int unsigned Cycles = 4000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic             wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [Width-1:0] wr_data;
  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [Width-1:0] rd_data;

  krl_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  logic [Width-1:0] model           [Depth];
  bit               written         [Depth];
  logic [Width-1:0] expected;
  bit               expected_known;
  int               cycle;
  int               reads_checked;
  int               same_cycle_hits;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  // Addresses come from a narrow window half the time, so writes and reads collide
  function automatic logic [AddrW-1:0] random_addr();
    if ($urandom_range(1) == 0) begin
      return AddrW'($urandom_range(3));
    end
    return AddrW'($urandom_range(Depth - 1));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en           <= 1'b0;
      rd_en           <= 1'b0;
      wr_addr         <= '0;
      rd_addr         <= '0;
      wr_data         <= '0;
      expected_known  <= 1'b0;
      cycle           <= 0;
      done_o          <= 1'b0;
      errors_o        <= 0;
      reads_checked   <= 0;
      same_cycle_hits <= 0;
      for (int i = 0; i < Depth; i++) written[i] = 1'b0;
    end else begin
      // Data seen now belongs to the last read, and holds until the next one
      if (expected_known) begin
        reads_checked <= reads_checked + 1;
        if (rd_data !== expected) begin
          errors_o <= errors_o + 1;
          $error("ram %0dx%0d: read data %h, expected %h", Depth, Width, rd_data, expected);
        end
      end

      // Read sees the array before this edge's write
      if (rd_en) begin
        expected       <= model[rd_addr];
        expected_known <= written[rd_addr];
        if (wr_en && wr_addr == rd_addr) same_cycle_hits <= same_cycle_hits + 1;
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end

      cycle <= cycle + 1;
      if (cycle < Cycles) begin
        wr_en   <= $urandom_range(2) != 0;
        wr_addr <= random_addr();
        wr_data <= random_word();
        rd_en   <= $urandom_range(2) != 0;
        rd_addr <= random_addr();
      end else begin
        wr_en  <= 1'b0;
        rd_en  <= 1'b0;
        done_o <= 1'b1;
      end
    end
  end

  final begin
    $display("ram %0dx%0d (%0d bits): %0d reads checked, %0d same-cycle write hits, %0d errors",
             Depth, Width, Depth * Width, reads_checked, same_cycle_hits, errors_o);
    if (reads_checked < Cycles / 4 || same_cycle_hits == 0) begin
      $error("ram %0dx%0d: too little coverage", Depth, Width);
    end
  end

endmodule
