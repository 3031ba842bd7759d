// Checks sw/krl_smp_regs.h against the register map of krl_smp_pkg and krl_smp_regs
module tb_smp_regs_header
  import krl_pkg::*;
  import krl_smp_pkg::*;
();

  localparam krl_smp_cfg_t Cfg = KrlSmpCfgFull;
  localparam int unsigned LastSlot = Cfg.num_slots - 1;
  localparam int unsigned BaseLoBits = ApbDataW - LineBytesW;

  import "DPI-C" function int krl_smp_header_value(
    input string name,
    output int unsigned value
  );

  logic                                clk;
  logic                                rst_n = 1'b1;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic            [     ApbAddrW-1:0] paddr;
  logic            [     ApbDataW-1:0] pwdata;
  logic            [     ApbStrbW-1:0] pstrb;
  logic                                pready;
  logic            [     ApbDataW-1:0] prdata;
  logic                                pslverr;
  krl_smp_slot_t   [Cfg.num_slots-1:0] slots;
  logic                                invalidate;
  logic                                sample;
  logic                                quad;
  logic            [          BankW:0] lookups;
  logic            [          BankW:0] misses;
  logic                                rsp_done;
  krl_smp_status_e                     rsp_status;

  int                                  errors = 0;

  krl_smp_regs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     ('0),
      .pready_o    (pready),
      .prdata_o    (prdata),
      .pslverr_o   (pslverr),
      .slots_o     (slots),
      .invalidate_o(invalidate),
      .sample_i    (sample),
      .quad_i      (quad),
      .lookups_i   (lookups),
      .misses_i    (misses),
      .rsp_done_i  (rsp_done),
      .rsp_status_i(rsp_status)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Header lookup
  function automatic int unsigned header(string name);
    int unsigned value;
    if (krl_smp_header_value(name, value) == 0) begin
      $display("ERROR: %s is not in the header table", name);
      errors++;
      return 0;
    end
    return value;
  endfunction

  // Field of a register word, by the header's shift and mask
  function automatic int unsigned field(int unsigned word, string name);
    return (word & header({name, "_MASK"})) >> header({name, "_SHIFT"});
  endfunction

  function automatic int unsigned place(int unsigned value, string name);
    return (value << header({name, "_SHIFT"})) & header({name, "_MASK"});
  endfunction

  function automatic void expect_equal(string what, int unsigned seen, int unsigned expected);
    if (seen != expected) begin
      $display("ERROR: %s is 0x%08h, expected 0x%08h", what, seen, expected);
      errors++;
    end
  endfunction

  // APB access
  task automatic apb(input logic write, input logic [ApbAddrW-1:0] addr,
                     input logic [ApbDataW-1:0] data, output logic [ApbDataW-1:0] read_data);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = '1;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    read_data = prdata;
    if (pslverr) begin
      $display("ERROR: PSLVERR at 0x%03h", addr);
      errors++;
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic check_read(string what, string offset, int unsigned expected);
    logic [ApbDataW-1:0] data;
    apb(1'b0, header({offset, "_OFFSET"}), '0, data);
    expect_equal(what, data, expected);
  endtask

  task automatic check_write(string what, string offset, int unsigned value, int unsigned expected);
    logic [ApbDataW-1:0] data;
    apb(1'b1, header({offset, "_OFFSET"}), value, data);
    apb(1'b0, header({offset, "_OFFSET"}), '0, data);
    expect_equal(what, data, expected);
  endtask

  // One response or one cycle of events
  task automatic respond(krl_smp_status_e status);
    @(negedge clk);
    rsp_done   = 1'b1;
    rsp_status = status;
    @(negedge clk);
    rsp_done = 1'b0;
  endtask

  task automatic check_slot(int unsigned k, string prefix, int unsigned word);
    logic          [ApbDataW-1:0] data;
    krl_smp_slot_t                slot;
    apb(1'b1, header({prefix, "_CTRL_OFFSET"}), word, data);
    slot = slots[k];
    expect_equal({prefix, " enable"}, slot.enable, field(word, "SLOT_ENABLE"));
    expect_equal({prefix, " log2 width"}, slot.log2_width, field(word, "SLOT_LOG2_WIDTH"));
    expect_equal({prefix, " log2 height"}, slot.log2_height, field(word, "SLOT_LOG2_HEIGHT"));
    expect_equal({prefix, " levels"}, slot.levels, field(word, "SLOT_LEVELS"));
    expect_equal({prefix, " format"}, slot.format, field(word, "SLOT_FORMAT"));
    expect_equal({prefix, " wrap u"}, slot.wrap_u, field(word, "SLOT_WRAP_U"));
    expect_equal({prefix, " wrap v"}, slot.wrap_v, field(word, "SLOT_WRAP_V"));
    expect_equal({prefix, " anisotropy"}, slot.aniso_log2, field(word, "SLOT_ANISO"));
    expect_equal({prefix, " mip filter"}, slot.mip_linear, field(word, "SLOT_MIP_LINEAR"));
    apb(1'b0, header({prefix, "_CTRL_OFFSET"}), '0, data);
    expect_equal({prefix, " CTRL"}, data, word);

    // Base address
    apb(1'b1, header({prefix, "_BASE_LO_OFFSET"}), 32'h8765_4321, data);
    apb(1'b1, header({prefix, "_BASE_HI_OFFSET"}), 32'hffff_abcd, data);
    expect_equal({prefix, " base bits 31:0"}, {slots[k].base_line[BaseLoBits-1:0], 6'b0},
                 32'h8765_4321 & header("SLOT_BASE_LO_MASK"));
    expect_equal({prefix, " base bits 47:32"}, 32'(slots[k].base_line >> BaseLoBits),
                 32'hffff_abcd & header("SLOT_BASE_HI_MASK"));
    check_write({prefix, " BASE_LO"}, {prefix, "_BASE_LO"}, '1, header("SLOT_BASE_LO_MASK"));
    check_write({prefix, " BASE_HI"}, {prefix, "_BASE_HI"}, '1, header("SLOT_BASE_HI_MASK"));
  endtask

  initial begin
    logic        [ApbDataW-1:0] data;
    int unsigned                word;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    sample     = 1'b0;
    quad       = 1'b0;
    lookups    = '0;
    misses     = '0;
    rsp_done   = 1'b0;
    rsp_status = KrlSmpStOk;
    rst_n      = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Codes and limits
    expect_equal("ST_OK", header("ST_OK"), KrlSmpStOk);
    expect_equal("ST_COORD", header("ST_COORD"), KrlSmpStCoord);
    expect_equal("ST_SLOT", header("ST_SLOT"), KrlSmpStSlot);
    expect_equal("ST_FETCH", header("ST_FETCH"), KrlSmpStFetch);
    expect_equal("FORMAT_R8", header("FORMAT_R8"), KrlSmpR8);
    expect_equal("FORMAT_RG8", header("FORMAT_RG8"), KrlSmpRg8);
    expect_equal("FORMAT_RGBA8", header("FORMAT_RGBA8"), KrlSmpRgba8);
    expect_equal("FORMAT_SRGBA8", header("FORMAT_SRGBA8"), KrlSmpSrgba8);
    expect_equal("WRAP_REPEAT", header("WRAP_REPEAT"), KrlSmpRepeat);
    expect_equal("WRAP_MIRROR", header("WRAP_MIRROR"), KrlSmpMirror);
    expect_equal("WRAP_EDGE", header("WRAP_EDGE"), KrlSmpEdge);
    expect_equal("WRAP_BORDER", header("WRAP_BORDER"), KrlSmpBorder);
    expect_equal("LOG2_SIZE_MAX", header("LOG2_SIZE_MAX"), LogSizeMax);
    expect_equal("LEVELS_MAX", header("LEVELS_MAX"), LevelsMax);
    expect_equal("ANISO_LOG2_MAX", header("ANISO_LOG2_MAX"), AnisoLog2Max);
    expect_equal("NUM_SLOTS_MAX", header("NUM_SLOTS_MAX"), 2 ** SlotW);
    expect_equal("SLOT_BASE_ALIGN", header("SLOT_BASE_ALIGN"), 2 ** LineBytesW);
    expect_equal("SLOT_BASE_LO_SHIFT", header("SLOT_BASE_LO_SHIFT"), LineBytesW);

    // Read-only values
    check_read("ID", "ID", header("ID_VALUE"));
    apb(1'b0, header("SIZES_OFFSET"), '0, data);
    expect_equal("SIZES lines per bank", field(data, "SIZES_BANK_LINES"), Cfg.num_lines / NumBanks);
    expect_equal("SIZES ways", field(data, "SIZES_WAYS"), Cfg.num_ways);
    expect_equal("SIZES slots", field(data, "SIZES_SLOTS"), Cfg.num_slots);
    expect_equal("SIZES reads", field(data, "SIZES_MAX_READS"), Cfg.max_reads);
    apb(1'b0, header("QUEUES_OFFSET"), '0, data);
    expect_equal("QUEUES quad depth", field(data, "QUEUES_QUAD_DEPTH"), Cfg.quad_depth);
    expect_equal("QUEUES read IDs", field(data, "QUEUES_READ_IDS"), Cfg.num_read_ids);
    expect_equal("QUEUES response depth", field(data, "QUEUES_RSP_DEPTH"), Cfg.rsp_depth);

    // Reset values
    check_read("STATUS reset value", "STATUS", header("STATUS_RESET"));
    check_read("SAMPLES reset value", "SAMPLES", header("COUNT_RESET"));
    check_read("MISSES reset value", "MISSES", header("COUNT_RESET"));
    check_read("SLOT_0_CTRL reset value", "SLOT0_CTRL", header("SLOT_CTRL_RESET"));
    check_read("SLOT_15_CTRL reset value", "SLOT15_CTRL", header("SLOT_CTRL_RESET"));

    // Invalidate
    apb(1'b1, header("CTRL_OFFSET"), header("CTRL_INVALIDATE_MASK"), data);
    expect_equal("invalidate after the CTRL write", invalidate, 1);
    check_read("CTRL", "CTRL", 0);

    // Status bits
    respond(KrlSmpStCoord);
    check_read("STATUS after a coordinate error", "STATUS", header("STATUS_COORD_MASK"));
    respond(KrlSmpStSlot);
    respond(KrlSmpStFetch);
    check_read("STATUS after every error", "STATUS", header("STATUS_COORD_MASK") | header(
               "STATUS_SLOT_MASK") | header("STATUS_FETCH_MASK"));
    check_write("STATUS after a clear", "STATUS", header("STATUS_SLOT_MASK"), header(
                "STATUS_COORD_MASK") | header("STATUS_FETCH_MASK"));
    check_write("STATUS after a full clear", "STATUS", header("STATUS_MASK"), 0);

    // Counters
    @(negedge clk);
    sample  = 1'b1;
    quad    = 1'b1;
    lookups = 3'd3;
    misses  = 3'd2;
    @(negedge clk);
    sample  = 1'b0;
    quad    = 1'b0;
    lookups = '0;
    misses  = '0;
    check_read("SAMPLES", "SAMPLES", 1);
    check_read("QUADS", "QUADS", 1);
    check_read("LOOKUPS", "LOOKUPS", 3);
    check_read("MISSES", "MISSES", 2);
    check_write("LOOKUPS after a write", "LOOKUPS", '1, header("COUNT_RESET"));

    // Slot fields, first and last slot
    word = place(1, "SLOT_ENABLE") | place(5, "SLOT_LOG2_WIDTH") | place(3, "SLOT_LOG2_HEIGHT") |
        place(4, "SLOT_LEVELS") | place(header("FORMAT_SRGBA8"), "SLOT_FORMAT") |
        place(header("WRAP_MIRROR"), "SLOT_WRAP_U") | place(header("WRAP_BORDER"), "SLOT_WRAP_V") |
        place(2, "SLOT_ANISO") | place(1, "SLOT_MIP_LINEAR");
    check_slot(0, "SLOT0", word);
    check_slot(LastSlot, "SLOT15", word ^ place(1, "SLOT_ENABLE"));
    expect_equal("last slot", LastSlot, 15);

    // Limits of a write of every bit
    word = header("SLOT_ENABLE_MASK") | place(header("LOG2_SIZE_MAX"), "SLOT_LOG2_WIDTH") | place(
        header("LOG2_SIZE_MAX"), "SLOT_LOG2_HEIGHT") | place(header("LEVELS_MAX"), "SLOT_LEVELS") |
        header("SLOT_FORMAT_MASK") | header("SLOT_WRAP_U_MASK") | header("SLOT_WRAP_V_MASK") |
        place(header("ANISO_LOG2_MAX"), "SLOT_ANISO") | header("SLOT_MIP_LINEAR_MASK");
    check_write("SLOT_0_CTRL writable bits", "SLOT0_CTRL", '1, word);

    if (errors != 0) $fatal(1, "FAILED with %0d errors", errors);
    $display("PASSED");
    $finish;
  end

endmodule
