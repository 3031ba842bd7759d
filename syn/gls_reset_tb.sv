`timescale 1ns / 1ps

// Reset of the krl_top netlist from an unknown state
module krl_gls_reset_tb;

  localparam real HalfPeriod = 1.25;
  localparam real DriveDelay = 0.1;
  localparam int UnknownCycles = 2;
  localparam int ResetCycles = 4;
  localparam int RunCycles = 12;

  localparam logic [11:0] FeaturesAddr = 12'h004;
  localparam int GateBit = 2;
  localparam int NumCycles = ResetCycles + RunCycles;

  logic clk = 1'b0;
  logic rst_n = 1'bx;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic [11:0] paddr = '0;

  always #(HalfPeriod) clk = ~clk;

  wire hit_req_ready;
  wire hit_rsp_valid;
  wire query_ready;
  wire query_rsp_valid;
  wire attr_arvalid;
  wire attr_rready;
  wire desc_arvalid;
  wire desc_rready;
  wire pready;
  wire pslverr;
  wire [31:0] prdata;

  // Every valid and select is held low and the data inputs at zero, so only
  // the flops and the register files start unknown.
  krl_top dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .hit_req_valid_i  (1'b0),
      .hit_req_ready_o  (hit_req_ready),
      .hit_req_i        ('0),
      .hit_rsp_valid_o  (hit_rsp_valid),
      .hit_rsp_ready_i  (1'b1),
      .hit_rsp_o        (),
      .query_valid_i    (1'b0),
      .query_ready_o    (query_ready),
      .query_req_i      ('0),
      .query_rsp_valid_o(query_rsp_valid),
      .query_rsp_o      (),
      .attr_arvalid_o   (attr_arvalid),
      .attr_arready_i   (1'b1),
      .attr_arid_o      (),
      .attr_araddr_o    (),
      .attr_arlen_o     (),
      .attr_arsize_o    (),
      .attr_arburst_o   (),
      .attr_arlock_o    (),
      .attr_arcache_o   (),
      .attr_arprot_o    (),
      .attr_arqos_o     (),
      .attr_rvalid_i    (1'b0),
      .attr_rready_o    (attr_rready),
      .attr_rid_i       ('0),
      .attr_rdata_i     ('0),
      .attr_rresp_i     ('0),
      .attr_rlast_i     (1'b0),
      .desc_arvalid_o   (desc_arvalid),
      .desc_arready_i   (1'b1),
      .desc_arid_o      (),
      .desc_araddr_o    (),
      .desc_arlen_o     (),
      .desc_arsize_o    (),
      .desc_arburst_o   (),
      .desc_arlock_o    (),
      .desc_arcache_o   (),
      .desc_arprot_o    (),
      .desc_arqos_o     (),
      .desc_rvalid_i    (1'b0),
      .desc_rready_o    (desc_rready),
      .desc_rid_i       ('0),
      .desc_rdata_i     ('0),
      .desc_rresp_i     ('0),
      .desc_rlast_i     (1'b0),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (1'b0),
      .paddr_i          (paddr),
      .pwdata_i         ('0),
      .pstrb_i          ('0),
      .pprot_i          ('0),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr)
  );

  // Samples
  // Row c holds the ports in cycle c - ResetCycles, so negative cycles are in
  // reset and cycle 0 is the first cycle after it.
  typedef struct packed {
    logic hit_req_ready;
    logic hit_rsp_valid;
    logic query_ready;
    logic query_rsp_valid;
    logic attr_arvalid;
    logic attr_rready;
    logic desc_arvalid;
    logic desc_rready;
    logic pready;
    logic pslverr;
  } ports_t;

  ports_t samples[NumCycles];
  logic gate_built;
  int errors = 0;

  function automatic string bit_text(input logic value);
    return $sformatf("%b", value);
  endfunction

  task automatic expect_port(input int cycle, input string name, input logic seen,
                             input logic expected);
    if (seen !== expected) begin
      $display("FAIL reset: cycle %0d, %s is %b, expected %b", cycle, name, seen, expected);
      errors++;
    end
  endtask

  // Expected values
  // The readies open as the specification's reset table gives. Without the
  // gate the query port stays closed. Nothing is requested, so every valid and
  // PSLVERR stay low.
  task automatic check_ports(input int cycle, input ports_t seen);
    logic port_open;
    port_open = cycle >= 1;
    expect_port(cycle, "hit_req_ready_o", seen.hit_req_ready, cycle >= 2 && cycle % 2 == 0);
    expect_port(cycle, "query_ready_o", seen.query_ready, port_open && gate_built);
    expect_port(cycle, "pready_o", seen.pready, port_open);
    expect_port(cycle, "attr_rready_o", seen.attr_rready, port_open);
    expect_port(cycle, "desc_rready_o", seen.desc_rready, port_open);
    expect_port(cycle, "hit_rsp_valid_o", seen.hit_rsp_valid, 1'b0);
    expect_port(cycle, "query_rsp_valid_o", seen.query_rsp_valid, 1'b0);
    expect_port(cycle, "attr_arvalid_o", seen.attr_arvalid, 1'b0);
    expect_port(cycle, "desc_arvalid_o", seen.desc_arvalid, 1'b0);
    expect_port(cycle, "pslverr_o", seen.pslverr, 1'b0);
  endtask

  // Build features
  // The netlist has no parameters, so the build is read from FEATURES after
  // the sampled cycles.
  task automatic read_features();
    @(posedge clk);
    #(DriveDelay);
    psel  = 1'b1;
    paddr = FeaturesAddr;
    @(posedge clk);
    #(DriveDelay);
    penable = 1'b1;
    do @(negedge clk); while (pready !== 1'b1 && rst_n);
    if ($isunknown(prdata) || pslverr !== 1'b0) begin
      $display("FAIL reset: FEATURES read returns %h with PSLVERR %b", prdata, pslverr);
      errors++;
    end
    gate_built = prdata[GateBit];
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
    $display("cycle rst_ni hit_req_ready hit_rsp_valid query_ready query_rsp_valid",
             " attr_arvalid attr_rready desc_arvalid desc_rready pready pslverr");
    repeat (UnknownCycles) @(posedge clk);
    #(DriveDelay) rst_n = 1'b0;
    for (int row = 0; row < NumCycles; row++) begin
      if (row > 0) begin
        @(posedge clk);
        if (row == ResetCycles) #(DriveDelay) rst_n = 1'b1;
      end
      @(negedge clk);
      samples[row] = '{
          hit_req_ready,
          hit_rsp_valid,
          query_ready,
          query_rsp_valid,
          attr_arvalid,
          attr_rready,
          desc_arvalid,
          desc_rready,
          pready,
          pslverr
      };
      $display("%5d %6s %13s %13s %11s %15s %12s %11s %12s %11s %6s %7s", row - ResetCycles,
               bit_text(rst_n), bit_text(hit_req_ready), bit_text(hit_rsp_valid), bit_text(
               query_ready), bit_text(query_rsp_valid), bit_text(attr_arvalid), bit_text(
               attr_rready), bit_text(desc_arvalid), bit_text(desc_rready), bit_text(pready),
               bit_text(pslverr));
    end

    read_features();
    if (gate_built) $display("FEATURES %h, gate built", prdata);
    else $display("FEATURES %h, gate left out", prdata);
    for (int row = 0; row < NumCycles; row++) begin
      check_ports(row - ResetCycles, samples[row]);
    end
    if (errors == 0) begin
      $display("PASS reset");
    end
    $finish;
  end

endmodule
