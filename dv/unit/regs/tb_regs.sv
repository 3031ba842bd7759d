// Register block unit testbench
module tb_regs;
  import krl_pkg::*;

  localparam krl_cfg_t Cfg = KrlCfgMin;
  localparam int NumKinds = 9;
  localparam int unsigned IdValue = 32'h4b52_4c01;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // Ready rule: cleared by reset, set by the first clock edge with reset high
  logic ready_expected;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_expected <= 1'b0;
    else ready_expected <= 1'b1;
  end

  logic                                                                       psel;
  logic                                                                       penable;
  logic                                                                       pwrite;
  logic          [              ApbAddrW-1:0]                                 paddr;
  logic          [              ApbDataW-1:0]                                 pwdata;
  logic          [              ApbStrbW-1:0]                                 pstrb;
  logic          [              AxiProtW-1:0]                                 pprot;
  logic                                                                       pready;
  logic          [              ApbDataW-1:0]                                 prdata;
  logic                                                                       pslverr;
  krl_lod_regs_t                                                              lod_regs;
  logic          [                 AddrW-1:0]                                 desc_base;
  logic                                                                       desc_base_write;
  logic                                                                       inv_valid;
  logic                                                                       inv_all;
  logic          [                TexIdW-1:0]                                 inv_tex_id;
  logic                                                                       event_valid;
  krl_status_e                                                                event_status;
  // Gate outputs, tied off in this build
  /* verilator lint_off UNUSEDSIGNAL */
  fp32_t         [        Cfg.num_groups-1:0]                                 group_budget;
  logic          [        Cfg.num_groups-1:0][$clog2(Cfg.num_levels + 1)-1:0] group_levels;
  logic                                                                       tbl_wr_valid;
  logic          [$clog2(Cfg.num_groups)-1:0]                                 tbl_wr_group;
  logic          [$clog2(Cfg.num_levels)-1:0]                                 tbl_wr_level;
  fp32_t                                                                      tbl_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  krl_regs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .lod_regs_o       (lod_regs),
      .desc_base_o      (desc_base),
      .desc_base_write_o(desc_base_write),
      .inv_valid_o      (inv_valid),
      .inv_all_o        (inv_all),
      .inv_tex_id_o     (inv_tex_id),
      .group_budget_o   (group_budget),
      .group_levels_o   (group_levels),
      .tbl_wr_valid_o   (tbl_wr_valid),
      .tbl_wr_group_o   (tbl_wr_group),
      .tbl_wr_level_o   (tbl_wr_level),
      .tbl_wr_data_o    (tbl_wr_data),
      .event_valid_i    (event_valid),
      .event_status_i   (event_status),
      .query_error_i    (1'b0)
  );

  // Register model, checked against every output in every cycle
  int errors;
  int unsigned m_bias;
  int unsigned m_min;
  int unsigned m_max;
  int unsigned m_clamp;
  int unsigned m_base_lo;
  int unsigned m_base_hi;
  int unsigned m_status;
  int unsigned m_count[NumKinds];
  int event_pct;
  int event_kind = -1;
  int n_reads;
  int n_writes;
  int n_errors;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  function automatic void model_reset();
    m_bias = 0;
    m_min = 'h2000;
    m_max = 'h1fff;
    m_clamp = 'h3600;
    m_base_lo = 0;
    m_base_hi = 0;
    m_status = 0;
    foreach (m_count[k]) m_count[k] = 0;
  endfunction

  function automatic int kind_of(krl_status_e status);
    case (status)
      KrlStErrNan: return 0;
      KrlStErrInf: return 1;
      KrlStErrZeroDir: return 2;
      KrlStErrFetch: return 3;
      KrlStErrDesc: return 4;
      KrlStErrRecord: return 5;
      KrlStWorldDegen: return 6;
      KrlStUvDegen: return 7;
      default: return -1;
    endcase
  endfunction

  function automatic int unsigned strobe_mask(logic [ApbStrbW-1:0] strb);
    int unsigned mask = 0;
    for (int b = 0; b < 4; b++) if (strb[b]) mask |= 32'hff << (8 * b);
    return mask;
  endfunction

  function automatic int unsigned merge(int unsigned old_value, int unsigned data,
                                        logic [ApbStrbW-1:0] strb);
    int unsigned mask = strobe_mask(strb);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // Addresses in the register table
  function automatic bit mapped(int unsigned addr);
    if (addr[1:0] != 0) return 1'b0;
    if (addr inside {'h000, 'h004, 'h010, 'h014, 'h018, 'h01c, 'h020, 'h024, 'h028, 'h030})
      return 1;
    return addr >= 'h040 && addr < 'h040 + 4 * NumKinds;
  endfunction

  function automatic int unsigned read_value(int unsigned addr);
    case (addr)
      'h000: return IdValue;
      'h004: return {29'd0, Cfg.en_gate, Cfg.en_curvature, Cfg.en_aniso};
      'h010: return m_bias;
      'h014: return m_min;
      'h018: return m_max;
      'h01c: return m_clamp;
      'h020: return m_base_lo;
      'h024: return m_base_hi;
      'h030: return m_status;
      default: begin
        if (addr >= 'h040 && addr < 'h040 + 4 * NumKinds) return m_count[(addr-'h040)/4];
        return 0;
      end
    endcase
  endfunction

  // Checks of this cycle's outputs, then the model's next state
  function automatic void check_cycle();
    bit access = psel && penable && ready_expected;
    bit wr = access && pwrite;
    int unsigned addr = 32'(paddr);
    int kind = event_valid ? kind_of(event_status) : -1;
    int unsigned inv_data = pwdata & strobe_mask(pstrb);

    if (pready != ready_expected) fail($sformatf("pready %0d, expected %0d", pready, ready_expected));
    if (access) begin
      if (pslverr != !mapped(addr)) fail($sformatf("pslverr %0d at %03h", pslverr, addr));
      if (!pwrite && mapped(addr) && prdata != read_value(addr)) begin
        fail($sformatf("read %03h: %08h, expected %08h", addr, prdata, read_value(addr)));
      end
      if (pwrite && prdata != 0) fail("prdata driven on a write");
      if (!mapped(addr)) n_errors++;
      if (pwrite) n_writes++;
      else n_reads++;
    end else if (pslverr || prdata != 0) begin
      fail("response outside the access phase");
    end

    if (desc_base_write != (wr && addr inside {'h020, 'h024})) fail("base write pulse");
    if (inv_valid != (wr && addr == 'h028)) fail("invalidate pulse");
    if (inv_valid && (inv_all != inv_data[31] || inv_tex_id != inv_data[15:0])) begin
      fail("invalidate fields");
    end
    if (32'($unsigned(
            lod_regs.lod_bias
        )) != m_bias || 32'($unsigned(
            lod_regs.lod_min
        )) != m_min || 32'($unsigned(
            lod_regs.lod_max
        )) != m_max || 32'($unsigned(
            lod_regs.nd_clamp
        )) != m_clamp) begin
      fail("lod register outputs");
    end
    if (desc_base != {m_base_hi[15:0], m_base_lo}) fail("descriptor base output");

    // Next state
    if (wr) begin
      case (addr)
        'h010:   m_bias = merge(m_bias, pwdata, pstrb) & 'h3fff;
        'h014:   m_min = merge(m_min, pwdata, pstrb) & 'h3fff;
        'h018:   m_max = merge(m_max, pwdata, pstrb) & 'h3fff;
        'h01c:   m_clamp = merge(m_clamp, pwdata, pstrb) & 'h3fff;
        'h020:   m_base_lo = merge(m_base_lo, pwdata, pstrb) & 'hffff_ffe0;
        'h024:   m_base_hi = merge(m_base_hi, pwdata, pstrb) & 'hffff;
        'h030:   m_status = m_status & ~(pwdata & strobe_mask(pstrb));
        default: ;
      endcase
    end
    if (kind >= 0) m_status |= 1 << kind;
    for (int k = 0; k < NumKinds; k++) begin
      if (wr && addr == 'h040 + 4 * k) m_count[k] = 0;
      else if (kind == k && m_count[k] != 32'hffff_ffff) m_count[k]++;
    end
  endfunction

  // Inputs change at the falling edge and are checked just after it
  always @(negedge clk) begin
    #1;
    if (rst_n) check_cycle();
  end

  function automatic krl_status_e status_of_kind(int kind);
    krl_status_e statuses[8] = '{
        KrlStErrNan,
        KrlStErrInf,
        KrlStErrZeroDir,
        KrlStErrFetch,
        KrlStErrDesc,
        KrlStErrRecord,
        KrlStWorldDegen,
        KrlStUvDegen
    };
    return statuses[kind];
  endfunction

  // Random response kinds, drawn each cycle, or one kind only
  always @(negedge clk) begin
    event_valid  = $urandom_range(99) < event_pct;
    event_status = event_kind >= 0 ? status_of_kind(event_kind) :
        krl_status_e'($urandom_range(15));
  end

  task automatic apb(bit write, int unsigned addr, int unsigned data, logic [3:0] strb);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = ApbAddrW'(addr);
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom_range(7));
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    paddr = ApbAddrW'($urandom());
    pwdata = $urandom();
  endtask

  // The specification gives no way to load a counter, so we force the design's counter just
  // below the top, then feed it events of its kind until it must stick at 2^32 - 1. Force takes
  // only constant selects, hence the case.
  localparam logic [31:0] CountPreload = 32'hffff_fff0;

  task automatic force_count(int kind, bit hold);
    case (kind)
      0: if (hold) force dut.count_q[0] = CountPreload; else release dut.count_q[0];
      1: if (hold) force dut.count_q[1] = CountPreload; else release dut.count_q[1];
      2: if (hold) force dut.count_q[2] = CountPreload; else release dut.count_q[2];
      3: if (hold) force dut.count_q[3] = CountPreload; else release dut.count_q[3];
      4: if (hold) force dut.count_q[4] = CountPreload; else release dut.count_q[4];
      5: if (hold) force dut.count_q[5] = CountPreload; else release dut.count_q[5];
      6: if (hold) force dut.count_q[6] = CountPreload; else release dut.count_q[6];
      default: if (hold) force dut.count_q[7] = CountPreload; else release dut.count_q[7];
    endcase
  endtask

  task automatic saturate(int kind);
    int reads_before = n_reads;
    @(negedge clk);
    #2;
    force_count(kind, 1'b1);
    m_count[kind] = CountPreload;
    @(negedge clk);
    #2;
    force_count(kind, 1'b0);
    apb(1'b0, 'h040 + 4 * kind, 0, 0);

    event_kind = kind;
    event_pct  = 100;
    repeat (12) @(negedge clk);
    apb(1'b0, 'h040 + 4 * kind, 0, 0);
    repeat (12) @(negedge clk);
    apb(1'b0, 'h040 + 4 * kind, 0, 0);
    event_pct = 0;
    @(negedge clk);
    apb(1'b0, 'h040 + 4 * kind, 0, 0);
    apb(1'b0, 'h030, 0, 0);
    event_kind = -1;

    if (m_count[kind] != 32'hffff_ffff || n_reads != reads_before + 5)
      fail($sformatf("COUNT_%0d: saturation not reached or not read", kind));
    apb(1'b1, 'h040 + 4 * kind, 0, 4'h0);
  endtask

  function automatic int unsigned random_addr();
    int unsigned mapped_addrs[$] = '{
        'h000,
        'h004,
        'h010,
        'h014,
        'h018,
        'h01c,
        'h020,
        'h024,
        'h028,
        'h030
    };
    int pick = $urandom_range(99);
    for (int k = 0; k < NumKinds; k++) mapped_addrs.push_back('h040 + 4 * k);
    if (pick < 70) return mapped_addrs[$urandom_range(mapped_addrs.size()-1)];
    if (pick < 80) return $urandom_range('hfff);
    if (pick < 85) return 'h100 + 4 * $urandom_range(1);
    if (pick < 90) return 'h200 + 4 * $urandom_range(63);
    if (pick < 95) return 'h300 + 4 * $urandom_range(63);
    return mapped_addrs[$urandom_range(mapped_addrs.size()-1)] + $urandom_range(1, 3);
  endfunction

  initial begin
    static int seed = 1;
    int reads_before;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors = 0;
    event_pct = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    model_reset();

    // Reset, then an access in the first cycle out of reset
    repeat (3) begin
      @(negedge clk);
      if (pready) fail("pready high in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    psel  = 1'b1;
    paddr = 'h014;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);

    // Reset values
    for (int unsigned a = 0; a < 'h64; a += 4) begin
      apb(1'b0, a, 0, 0);
      @(negedge clk);
    end

    // Random accesses under random responses
    event_pct = 60;
    for (int i = 0; i < 20000; i++) begin
      apb($urandom_range(1) == 1, random_addr(), $urandom(), 4'($urandom_range(15)));
      @(negedge clk);
      if ($urandom_range(3) == 0) @(negedge clk);
    end

    // Counter saturation, one kind at a time
    event_pct = 0;
    for (int kind = 0; kind < 8; kind++) saturate(kind);

    // Reset in mid-traffic, with an access in its access phase in the first cycle
    event_pct = 0;
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 'h018;
    repeat (2) @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    reads_before = n_reads;
    repeat (2) @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    if (n_reads != reads_before + 1) fail("access in the first cycle: no single wait state");
    @(negedge clk);
    for (int unsigned a = 0; a < 'h64; a += 4) begin
      apb(1'b0, a, 0, 0);
      @(negedge clk);
    end

    $display("reads %0d, writes %0d, unmapped %0d", n_reads, n_writes, n_errors);
    if (errors != 0) $fatal(1, "FAILED with %0d errors", errors);
    $display("PASSED");
    $finish;
  end

endmodule
