// Testbench of the RAM wrapper in macro and flop form and of the FIFO
module krl_prims_tb;

  localparam int unsigned NumRams = 8;
  localparam int unsigned FifoDepth = 5;
  localparam int unsigned FifoCycles = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [NumRams-1:0] ram_done;
  int ram_errors[NumRams];

  always #5 clk = ~clk;

  // One instance of each shape: macro columns with padding, both macro
  // depths, banks of 128 rows, and flops at and below the 4,096-bit limit
  krl_ram_check #(
      .Depth(128),
      .Width(256)
  ) u_ram_0 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(ram_done[0]),
      .errors_o(ram_errors[0])
  );
  krl_ram_check #(
      .Depth(100),
      .Width(50)
  ) u_ram_1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(ram_done[1]),
      .errors_o(ram_errors[1])
  );
  krl_ram_check #(
      .Depth(40),
      .Width(130)
  ) u_ram_2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(ram_done[2]),
      .errors_o(ram_errors[2])
  );
  krl_ram_check #(
      .Depth(20),
      .Width(300)
  ) u_ram_3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(ram_done[3]),
      .errors_o(ram_errors[3])
  );
  krl_ram_check #(
      .Depth(300),
      .Width(40)
  ) u_ram_4 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(ram_done[4]),
      .errors_o(ram_errors[4])
  );
  krl_ram_check #(
      .Depth(128),
      .Width(49)
  ) u_ram_5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(ram_done[5]),
      .errors_o(ram_errors[5])
  );
  krl_ram_check #(
      .Depth(128),
      .Width(32)
  ) u_ram_6 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(ram_done[6]),
      .errors_o(ram_errors[6])
  );
  krl_ram_check #(
      .Depth(16),
      .Width(7)
  ) u_ram_7 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(ram_done[7]),
      .errors_o(ram_errors[7])
  );

  // FIFO against a queue
  typedef logic [7:0] byte_t;

  logic  fifo_push;
  logic  fifo_pop;
  byte_t fifo_in;
  byte_t fifo_out;
  logic  fifo_full;
  logic  fifo_empty;
  byte_t fifo_model[$];
  int    fifo_cycle;
  int    fifo_errors;
  int    fifo_full_seen;
  int    fifo_pops;
  bit    fifo_done;

  krl_fifo #(
      .Depth (FifoDepth),
      .data_t(byte_t)
  ) u_fifo (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (fifo_push),
      .data_i (fifo_in),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (fifo_out),
      .empty_o(fifo_empty)
  );

  // Push and pop are wanted at random and gated by the flags, like a user would
  logic fifo_push_want;
  logic fifo_pop_want;

  assign fifo_push = fifo_push_want && !fifo_full;
  assign fifo_pop  = fifo_pop_want && !fifo_empty;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fifo_full != (fifo_model.size() == FifoDepth) || fifo_empty != (fifo_model.size() == 0)) begin
        fifo_errors++;
        $error("fifo flags full %b empty %b with %0d entries", fifo_full, fifo_empty,
               fifo_model.size());
      end
      if (fifo_pop) begin
        fifo_pops++;
        if (fifo_out !== fifo_model[0]) begin
          fifo_errors++;
          $error("fifo data %h, expected %h", fifo_out, fifo_model[0]);
        end
        void'(fifo_model.pop_front());
      end
      if (fifo_push) fifo_model.push_back(fifo_in);
      if (fifo_full) fifo_full_seen++;
      fifo_in <= byte_t'($urandom());
      // Alternate fill-heavy and drain-heavy periods
      if (fifo_cycle < FifoCycles) begin
        fifo_push_want <= $urandom_range(99) < ((fifo_cycle / 500) % 2 == 0 ? 70 : 30);
        fifo_pop_want  <= $urandom_range(99) < ((fifo_cycle / 500) % 2 == 0 ? 30 : 70);
      end else begin
        fifo_push_want <= 1'b0;
        fifo_pop_want  <= 1'b0;
      end
      fifo_cycle <= fifo_cycle + 1;
      if (fifo_cycle >= FifoCycles) fifo_done <= 1'b1;
    end
  end

  initial begin
    int errors;
    fifo_cycle = 0;
    fifo_errors = 0;
    fifo_full_seen = 0;
    fifo_pops = 0;
    fifo_done = 1'b0;
    fifo_push_want = 1'b0;
    fifo_pop_want = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (ram_done == '1 && fifo_done);
    repeat (2) @(posedge clk);
    errors = fifo_errors;
    foreach (ram_errors[i]) errors += ram_errors[i];
    $display("fifo depth %0d: %0d pops checked, full in %0d cycles, %0d errors", FifoDepth,
             fifo_pops, fifo_full_seen, fifo_errors);
    if (fifo_full_seen == 0 || fifo_pops < FifoCycles / 4) begin
      errors++;
      $error("fifo: too little coverage");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
