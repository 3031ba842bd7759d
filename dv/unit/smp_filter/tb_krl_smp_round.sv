// Rounding unit testbench: sums over the whole 45-bit range, one per clock
module tb_krl_smp_round
  import krl_pkg::*;
  import krl_smp_pkg::*;
  import tb_smp_filter_pkg::*;
#(
    parameter int unsigned Count = 250000
);

  localparam int unsigned SumW = 45;
  localparam longint unsigned SumMax = (64'd1 << SumW) - 1;
  localparam int unsigned Latency = 4;

  typedef struct {
    longint unsigned total[NumChannels];
    bit              srgb;
    int unsigned     probes_log2;
    int unsigned     serial;
  } item_t;

  logic                              clk;
  logic                              rst_n = 1'b1;
  logic                              valid_in;
  logic  [NumChannels-1:0][SumW-1:0] sum_in;
  logic                              srgb_in;
  logic  [     AnisoW-1:0]           probes_log2_in;
  logic  [           31:0]           side_in;
  logic                              valid_out;
  fp32_t [NumChannels-1:0]           color_out;
  logic  [           31:0]           side_out;

  krl_smp_round #(
      .SumW  (SumW),
      .side_t(logic [31:0])
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .valid_i      (valid_in),
      .sum_i        (sum_in),
      .srgb_i       (srgb_in),
      .probes_log2_i(probes_log2_in),
      .side_i       (side_in),
      .valid_o      (valid_out),
      .color_o      (color_out),
      .side_o       (side_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  item_t       pending        [$];
  int unsigned errors;
  int unsigned checked;
  int unsigned sent;
  longint      cycle;
  int unsigned in_valid_cycles[$];

  // Sums of every size, exact multiples of 255 and their neighbours, and near FP32 ties
  function automatic longint unsigned draw_sum();
    longint unsigned value;
    longint unsigned mant;
    int unsigned     length;
    int              shift;
    case ($urandom_range(
        9
    ))
      0: value = 0;
      1: value = SumMax - longint'($urandom_range(3));
      2: value = 64'd1 << $urandom_range(SumW - 1);
      3: begin
        value = (({$urandom, $urandom} % (SumMax / 255)) * 255);
        value = value + longint'($urandom_range(2)) - 1;
      end
      4, 5: begin
        // 255 times a 25-bit odd number, shifted: the value sits on or next to a tie
        mant  = 64'($urandom & 32'h00ff_ffff) | 64'h0100_0001;
        shift = $urandom_range(11) - 12;
        value = shift >= 0 ? (mant * 255) << shift : (mant * 255) >> -shift;
        value = value + longint'($urandom_range(2)) - 1;
        value &= SumMax;
      end
      default: begin
        length = $urandom_range(SumW, 1);
        value  = {$urandom, $urandom} & ((64'd1 << length) - 1);
      end
    endcase
    return value;
  endfunction

  task automatic drive_one(bit valid);
    item_t item;
    valid_in <= valid;
    if (!valid) return;
    for (int ch = 0; ch < NumChannels; ch++) begin
      item.total[ch] = draw_sum();
      sum_in[ch] <= item.total[ch][SumW-1:0];
    end
    item.srgb        = $urandom_range(1) != 0;
    item.probes_log2 = $urandom_range(7);
    item.serial      = sent;
    srgb_in        <= item.srgb;
    probes_log2_in <= AnisoW'(item.probes_log2);
    side_in        <= sent;
    pending.push_back(item);
    sent++;
  endtask

  // Checker
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && valid_out) begin
      item_t item;
      bit [31:0] expected;
      if (pending.size() == 0) begin
        errors++;
        $error("cycle %0d: output with nothing pending", cycle);
      end else begin
        item = pending.pop_front();
        if (side_out != item.serial) begin
          errors++;
          $error("cycle %0d: side %0d, expected %0d", cycle, side_out, item.serial);
        end
        for (int ch = 0; ch < NumChannels; ch++) begin
          expected =
              expected_value(item.total[ch], item.srgb && ch < NumChannels - 1, item.probes_log2);
          if (color_out[ch] !== expected) begin
            errors++;
            if (errors < 20) begin
              $error("A %0d srgb %0d n %0d channel %0d: got %h expected %h", item.total[ch],
                     item.srgb, item.probes_log2, ch, color_out[ch], expected);
            end
          end
          checked++;
        end
      end
    end
  end

  // Latency of one isolated sum
  task automatic measure_latency();
    int unsigned cycles;
    @(negedge clk);
    drive_one(1'b1);
    @(negedge clk);
    drive_one(1'b0);
    cycles = 1;
    while (!valid_out) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles != Latency) begin
      errors++;
      $error("latency %0d, expected %0d", cycles, Latency);
    end
  endtask

  initial begin
    errors   = 0;
    checked  = 0;
    sent     = 0;
    cycle    = 0;
    rst_n    = 1'b0;
    valid_in = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    measure_latency();
    repeat (Latency + 2) @(negedge clk);

    // Back to back, with gaps now and then
    for (int i = 0; i < Count; i++) begin
      drive_one($urandom_range(15) != 0);
      @(negedge clk);
    end
    drive_one(1'b0);
    repeat (Latency + 2) @(negedge clk);

    if (pending.size() != 0) begin
      errors++;
      $error("%0d sums never came out", pending.size());
    end
    $display("round: %0d channel values checked, %0d errors", checked, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
