`timescale 1ns / 1ps

// Reset of the krl_smp_top netlist from an unknown state
module krl_gls_smp_reset_tb;

  localparam real HalfPeriod = 1.25;
  localparam real DriveDelay = 0.1;
  localparam int UnknownCycles = 2;
  localparam int ResetCycles = 4;
  localparam int RunCycles = 12;

  localparam logic [11:0] IdAddr = 12'h000;
  localparam logic [31:0] IdValue = 32'h534D_5001;
  localparam int NumCycles = ResetCycles + RunCycles;

  logic clk = 1'b0;
  logic rst_n = 1'bx;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic [11:0] paddr = '0;

  always #(HalfPeriod) clk = ~clk;

  wire req_ready;
  wire rsp_valid;
  wire arvalid;
  wire rready;
  wire pready;
  wire pslverr;
  wire [31:0] prdata;

  // Every valid and select is held low and the data inputs at zero, so only
  // the flops and the register files start unknown.
  krl_smp_top dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(1'b0),
      .req_ready_o(req_ready),
      .req_i      ('0),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(1'b1),
      .rsp_o      (),
      .arvalid_o  (arvalid),
      .arready_i  (1'b1),
      .arid_o     (),
      .araddr_o   (),
      .arlen_o    (),
      .arsize_o   (),
      .arburst_o  (),
      .arlock_o   (),
      .arcache_o  (),
      .arprot_o   (),
      .arqos_o    (),
      .rvalid_i   (1'b0),
      .rready_o   (rready),
      .rid_i      ('0),
      .rdata_i    ('0),
      .rresp_i    ('0),
      .rlast_i    (1'b0),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (1'b0),
      .paddr_i    (paddr),
      .pwdata_i   ('0),
      .pstrb_i    ('0),
      .pprot_i    ('0),
      .pready_o   (pready),
      .prdata_o   (prdata),
      .pslverr_o  (pslverr)
  );

  // Samples
  // Row c holds the ports in cycle c - ResetCycles, so negative cycles are in
  // reset and cycle 0 is the first cycle after it.
  typedef struct packed {
    logic req_ready;
    logic rsp_valid;
    logic arvalid;
    logic rready;
    logic pready;
    logic pslverr;
  } ports_t;

  ports_t samples[NumCycles];
  int errors = 0;

  function automatic string bit_text(input logic value);
    return $sformatf("%b", value);
  endfunction

  task automatic expect_port(input int cycle, input string name, input logic seen,
                             input logic expected);
    if (seen !== 1'b0 && seen !== 1'b1) begin
      $display("FAIL reset: cycle %0d, %s is unknown (%b)", cycle, name, seen);
      errors++;
    end else if (seen !== expected) begin
      $display("FAIL reset: cycle %0d, %s is %b, expected %b", cycle, name, seen, expected);
      errors++;
    end
  endtask

  // Expected values
  // The readies open in cycle 1, as the specification's reset rules give.
  // Nothing is requested, so the sampler is never busy, and every valid and
  // PSLVERR stay low.
  task automatic check_ports(input int cycle, input ports_t seen);
    logic port_open;
    port_open = cycle >= 1;
    expect_port(cycle, "req_ready_o", seen.req_ready, port_open);
    expect_port(cycle, "rready_o", seen.rready, port_open);
    expect_port(cycle, "pready_o", seen.pready, port_open);
    expect_port(cycle, "rsp_valid_o", seen.rsp_valid, 1'b0);
    expect_port(cycle, "arvalid_o", seen.arvalid, 1'b0);
    expect_port(cycle, "pslverr_o", seen.pslverr, 1'b0);
  endtask

  // Identifier read
  // One APB read of ID after the sampled cycles shows that the register port
  // answers with known data.
  task automatic read_id();
    @(posedge clk);
    #(DriveDelay);
    psel  = 1'b1;
    paddr = IdAddr;
    @(posedge clk);
    #(DriveDelay);
    penable = 1'b1;
    do @(negedge clk); while (pready !== 1'b1 && rst_n);
    $display("ID %h, PSLVERR %b", prdata, pslverr);
    if (prdata !== IdValue || pslverr !== 1'b0) begin
      $display("FAIL reset: ID read returns %h with PSLVERR %b, expected %h with 0", prdata,
               pslverr, IdValue);
      errors++;
    end
    @(posedge clk);
    #(DriveDelay);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Sequence
  // Reset falls and rises just after a rising edge, as a synchronous release
  // does. The ports are sampled at each falling edge, from the first cycle of
  // reset on.
  initial begin
    $display("cycle rst_ni req_ready rsp_valid arvalid rready pready pslverr");
    repeat (UnknownCycles) @(posedge clk);
    #(DriveDelay) rst_n = 1'b0;
    for (int row = 0; row < NumCycles; row++) begin
      if (row > 0) begin
        @(posedge clk);
        if (row == ResetCycles) #(DriveDelay) rst_n = 1'b1;
      end
      @(negedge clk);
      samples[row] = '{req_ready, rsp_valid, arvalid, rready, pready, pslverr};
      $display("%5d %6s %9s %9s %7s %6s %6s %7s", row - ResetCycles, bit_text(rst_n), bit_text(
               req_ready), bit_text(rsp_valid), bit_text(arvalid), bit_text(rready), bit_text(
               pready), bit_text(pslverr));
    end

    read_id();
    for (int row = 0; row < NumCycles; row++) begin
      check_ports(row - ResetCycles, samples[row]);
    end
    if (errors == 0) begin
      $display("PASS reset");
    end
    $finish;
  end

endmodule
