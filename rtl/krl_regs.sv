// APB4 register block
//
// A zero-wait-state APB4 slave with the LOD bias and clamps, the descriptor base, the invalidate
// command and the response counters. Reads are decoded combinationally in the access phase. Builds
// with the geometry-LOD gate add the group budgets, level counts and the error table window.
module krl_regs
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    localparam int unsigned NumGroups = Cfg.num_groups,
    localparam int unsigned GroupIdxW = $clog2(Cfg.num_groups),
    localparam int unsigned LevelIdxW = $clog2(Cfg.num_levels),
    localparam int unsigned LevelCountW = $clog2(Cfg.num_levels + 1)
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [ApbStrbW-1:0] pstrb_i,
    // Protection attributes do not change any access
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AxiProtW-1:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,

    // Register values
    output krl_lod_regs_t              lod_regs_o,
    output logic          [ AddrW-1:0] desc_base_o,
    output logic                       desc_base_write_o,
    output logic                       inv_valid_o,
    output logic                       inv_all_o,
    output logic          [TexIdW-1:0] inv_tex_id_o,

    // Gate group registers and error table writes
    output fp32_t [NumGroups-1:0]                  group_budget_o,
    output logic  [NumGroups-1:0][LevelCountW-1:0] group_levels_o,
    output logic                                   tbl_wr_valid_o,
    output logic  [GroupIdxW-1:0]                  tbl_wr_group_o,
    output logic  [LevelIdxW-1:0]                  tbl_wr_level_o,
    output fp32_t                                  tbl_wr_data_o,

    // Responses and answers to count
    input logic        event_valid_i,
    input krl_status_e event_status_i,
    input logic        query_error_i
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned WordAlignW = 2;
  localparam int unsigned CountW = ApbDataW;
  localparam int unsigned CountIdxW = $clog2(NumCounters);
  localparam int unsigned BaseLoW = ApbDataW - DescAlignW;
  localparam int unsigned BaseHiW = AddrW - ApbDataW;
  localparam int unsigned InvAllBit = ApbDataW - 1;
  localparam logic [ApbAddrW-1:0] CntEnd = RegCntBase + ApbAddrW'(NumCounters * ApbStrbW);
  localparam logic [CountW-1:0] CountMax = '1;

  // Counter kinds
  localparam int unsigned KindErrNan = 0;
  localparam int unsigned KindErrInf = 1;
  localparam int unsigned KindErrZeroDir = 2;
  localparam int unsigned KindErrFetch = 3;
  localparam int unsigned KindErrDesc = 4;
  localparam int unsigned KindErrRecord = 5;
  localparam int unsigned KindWorldDegen = 6;
  localparam int unsigned KindUvDegen = 7;
  localparam int unsigned KindQueryError = 8;

  // Gate registers
  localparam logic [ApbAddrW-1:0] GroupSpan = ApbAddrW'(NumGroups * ApbStrbW);
  localparam int unsigned GateLevelLsb = 8;
  localparam int unsigned GroupSelW = GroupW;

  typedef enum logic [3:0] {
    SelNone,
    SelId,
    SelFeatures,
    SelLodBias,
    SelLodMin,
    SelLodMax,
    SelNdClamp,
    SelBaseLo,
    SelBaseHi,
    SelInvalidate,
    SelStatus,
    SelCount,
    SelGateAddr,
    SelGateData,
    SelBudget,
    SelLevels
  } reg_sel_e;

  logic                            ready_q;
  logic                            access;
  logic                            wr;
  reg_sel_e                        sel;
  logic          [  CountIdxW-1:0] cnt_idx;
  logic          [   ApbDataW-1:0] strb_mask;
  logic          [   ApbDataW-1:0] wdata_masked;
  logic          [   ApbDataW-1:0] rdata;
  logic          [   ApbDataW-1:0] gate_rdata;

  krl_lod_regs_t                   lod_q;
  logic          [    BaseLoW-1:0] base_lo_q;
  logic          [    BaseHiW-1:0] base_hi_q;
  logic          [NumCounters-1:0] status_q;
  logic          [NumCounters-1:0] event_kind;
  logic          [     CountW-1:0] count_q      [NumCounters];

  // Merge the strobed bytes of the write data into a register's current value
  function automatic logic [ApbDataW-1:0] merge_bytes(
      logic [ApbDataW-1:0] old_value, logic [ApbDataW-1:0] new_value, logic [ApbDataW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Access phase
  // Ready rises at the first clock after reset, so an access already in its access phase in the
  // first cycle gets one wait state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready_o = ready_q;
  assign access = psel_i && penable_i && pready_o;
  assign wr = access && pwrite_i;

  always_comb begin
    for (int unsigned b = 0; b < ApbStrbW; b++) begin
      strb_mask[b*ByteW+:ByteW] = {ByteW{pstrb_i[b]}};
    end
  end

  assign wdata_masked = pwdata_i & strb_mask;

  // Address decode
  assign cnt_idx = CountIdxW'((paddr_i - RegCntBase) >> WordAlignW);

  always_comb begin
    sel = SelNone;
    if (paddr_i[WordAlignW-1:0] == '0) begin
      unique case (paddr_i)
        RegId:         sel = SelId;
        RegFeatures:   sel = SelFeatures;
        RegLodBias:    sel = SelLodBias;
        RegLodMin:     sel = SelLodMin;
        RegLodMax:     sel = SelLodMax;
        RegNdClamp:    sel = SelNdClamp;
        RegDescBaseLo: sel = SelBaseLo;
        RegDescBaseHi: sel = SelBaseHi;
        RegInvalidate: sel = SelInvalidate;
        RegStatus:     sel = SelStatus;
        default: begin
          if (paddr_i >= RegCntBase && paddr_i < CntEnd) begin
            sel = SelCount;
          end else if (Cfg.en_gate && paddr_i == RegGateAddr) begin
            sel = SelGateAddr;
          end else if (Cfg.en_gate && paddr_i == RegGateData) begin
            sel = SelGateData;
          end else if (Cfg.en_gate && paddr_i >= RegGroupBudget
                       && paddr_i < RegGroupBudget + GroupSpan) begin
            sel = SelBudget;
          end else if (Cfg.en_gate && paddr_i >= RegGroupLevels
                       && paddr_i < RegGroupLevels + GroupSpan) begin
            sel = SelLevels;
          end
        end
      endcase
    end
  end

  // Read data
  always_comb begin
    rdata = '0;
    unique case (sel)
      SelId:       rdata = KrlIdValue;
      SelFeatures: rdata = ApbDataW'({Cfg.en_gate, Cfg.en_curvature, Cfg.en_aniso});
      SelLodBias:  rdata = ApbDataW'($unsigned(lod_q.lod_bias));
      SelLodMin:   rdata = ApbDataW'($unsigned(lod_q.lod_min));
      SelLodMax:   rdata = ApbDataW'($unsigned(lod_q.lod_max));
      SelNdClamp:  rdata = ApbDataW'($unsigned(lod_q.nd_clamp));
      SelBaseLo:   rdata = {base_lo_q, DescAlignW'(0)};
      SelBaseHi:   rdata = ApbDataW'(base_hi_q);
      SelStatus:   rdata = ApbDataW'(status_q);
      SelCount:    rdata = count_q[cnt_idx];
      SelGateAddr: rdata = gate_rdata;
      SelBudget:   rdata = gate_rdata;
      SelLevels:   rdata = gate_rdata;
      default:     rdata = '0;
    endcase
  end

  assign prdata_o  = access && !pwrite_i ? rdata : '0;
  assign pslverr_o = access && sel == SelNone;

  // Read-write registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lod_q.lod_bias <= LodBiasReset;
      lod_q.lod_min  <= LodMinReset;
      lod_q.lod_max  <= LodMaxReset;
      lod_q.nd_clamp <= NdClampReset;
      base_lo_q      <= '0;
      base_hi_q      <= '0;
    end else begin
      if (wr) begin
        unique case (sel)
          SelLodBias: begin
            lod_q.lod_bias <=
                LodW'(merge_bytes(ApbDataW'($unsigned(lod_q.lod_bias)), pwdata_i, strb_mask));
          end
          SelLodMin: begin
            lod_q.lod_min <=
                LodW'(merge_bytes(ApbDataW'($unsigned(lod_q.lod_min)), pwdata_i, strb_mask));
          end
          SelLodMax: begin
            lod_q.lod_max <=
                LodW'(merge_bytes(ApbDataW'($unsigned(lod_q.lod_max)), pwdata_i, strb_mask));
          end
          SelNdClamp: begin
            lod_q.nd_clamp <=
                LodW'(merge_bytes(ApbDataW'($unsigned(lod_q.nd_clamp)), pwdata_i, strb_mask));
          end
          SelBaseLo: begin
            base_lo_q <= BaseLoW
                '(merge_bytes({base_lo_q, DescAlignW'(0)}, pwdata_i, strb_mask) >> DescAlignW);
          end
          SelBaseHi: begin
            base_hi_q <= BaseHiW'(merge_bytes(ApbDataW'(base_hi_q), pwdata_i, strb_mask));
          end
          default: ;
        endcase
      end
    end
  end

  assign lod_regs_o = lod_q;
  assign desc_base_o = {base_hi_q, base_lo_q, DescAlignW'(0)};
  assign desc_base_write_o = wr && (sel == SelBaseLo || sel == SelBaseHi);

  // Invalidate command
  assign inv_valid_o = wr && sel == SelInvalidate;
  assign inv_all_o = wdata_masked[InvAllBit];
  assign inv_tex_id_o = wdata_masked[TexIdW-1:0];

  // Gate registers
  if (Cfg.en_gate) begin : gen_gate
    logic  [GroupSelW-1:0]                  group_idx;
    logic  [GroupIdxW-1:0]                  reg_group;
    logic  [ ApbDataW-1:0]                  addr_value;
    logic  [GroupIdxW-1:0]                  ptr_group_q;
    logic  [LevelIdxW-1:0]                  ptr_level_q;
    fp32_t [NumGroups-1:0]                  budget_q;
    logic  [NumGroups-1:0][LevelCountW-1:0] levels_q;

    assign group_idx  = GroupSelW'(paddr_i >> WordAlignW);
    assign reg_group  = GroupIdxW'(group_idx);
    assign addr_value = (ApbDataW'(ptr_level_q) << GateLevelLsb) | ApbDataW'(ptr_group_q);

    always_comb begin
      unique case (sel)
        SelGateAddr: gate_rdata = addr_value;
        SelBudget:   gate_rdata = budget_q[reg_group];
        SelLevels:   gate_rdata = ApbDataW'(levels_q[reg_group]);
        default:     gate_rdata = '0;
      endcase
    end

    // Table pointer, budgets and level counts
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ptr_group_q <= '0;
        ptr_level_q <= '0;
        budget_q    <= '0;
        levels_q    <= '0;
      end else if (wr) begin
        unique case (sel)
          SelGateAddr: begin
            ptr_group_q <= GroupIdxW'(merge_bytes(addr_value, pwdata_i, strb_mask));
            ptr_level_q <= LevelIdxW'(merge_bytes(addr_value, pwdata_i, strb_mask) >> GateLevelLsb);
          end
          SelGateData: begin
            if (ptr_level_q == LevelIdxW'(Cfg.num_levels - 1)) begin
              ptr_level_q <= '0;
            end else begin
              ptr_level_q <= ptr_level_q + 1'b1;
            end
          end
          SelBudget: begin
            budget_q[reg_group] <= merge_bytes(budget_q[reg_group], pwdata_i, strb_mask);
          end
          SelLevels: begin
            levels_q[reg_group] <=
                LevelCountW'(merge_bytes(ApbDataW'(levels_q[reg_group]), pwdata_i, strb_mask));
          end
          default: ;
        endcase
      end
    end

    assign group_budget_o = budget_q;
    assign group_levels_o = levels_q;

    // Table write, in the access cycle so that the next query sees it
    assign tbl_wr_valid_o = wr && sel == SelGateData;
    assign tbl_wr_group_o = ptr_group_q;
    assign tbl_wr_level_o = ptr_level_q;
    assign tbl_wr_data_o  = wdata_masked;
  end else begin : gen_no_gate
    assign gate_rdata     = '0;
    assign group_budget_o = '0;
    assign group_levels_o = '0;
    assign tbl_wr_valid_o = 1'b0;
    assign tbl_wr_group_o = '0;
    assign tbl_wr_level_o = '0;
    assign tbl_wr_data_o  = '0;
  end

  // Response kinds
  always_comb begin
    event_kind = '0;
    if (event_valid_i) begin
      unique case (event_status_i)
        KrlStErrNan:     event_kind[KindErrNan] = 1'b1;
        KrlStErrInf:     event_kind[KindErrInf] = 1'b1;
        KrlStErrZeroDir: event_kind[KindErrZeroDir] = 1'b1;
        KrlStErrFetch:   event_kind[KindErrFetch] = 1'b1;
        KrlStErrDesc:    event_kind[KindErrDesc] = 1'b1;
        KrlStErrRecord:  event_kind[KindErrRecord] = 1'b1;
        KrlStWorldDegen: event_kind[KindWorldDegen] = 1'b1;
        KrlStUvDegen:    event_kind[KindUvDegen] = 1'b1;
        default:         ;
      endcase
    end
    event_kind[KindQueryError] = query_error_i;
  end

  // Status and counters
  // A sticky bit set by a response wins over a clear in the same cycle, so no event is lost
  // from STATUS. A counter clear wins over a count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      for (int unsigned k = 0; k < NumCounters; k++) begin
        count_q[k] <= '0;
      end
    end else begin
      if (wr && sel == SelStatus) begin
        status_q <= (status_q & ~wdata_masked[NumCounters-1:0]) | event_kind;
      end else begin
        status_q <= status_q | event_kind;
      end
      for (int unsigned k = 0; k < NumCounters; k++) begin
        if (wr && sel == SelCount && cnt_idx == CountIdxW'(k)) begin
          count_q[k] <= '0;
        end else if (event_kind[k] && count_q[k] != CountMax) begin
          count_q[k] <= count_q[k] + 1'b1;
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  ready_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o);
  ready_after_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o == $past(rst_ni));
  response_in_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !access |-> prdata_o == '0 && !pslverr_o);
  pulses_on_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_o || desc_base_write_o |-> wr && !pslverr_o);
  read_only_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr && (sel == SelId || sel == SelFeatures || sel == SelInvalidate || sel == SelNone)
    |=> $stable(
      lod_regs_o
  ) && $stable(
      desc_base_o
  ));
  table_write_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_wr_valid_o |-> wr && !pslverr_o);
  group_regs_on_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wr && (sel == SelBudget || sel == SelLevels)) |=> $stable(
      group_budget_o
  ) && $stable(
      group_levels_o
  ));
  setup_before_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ));
  if (!Cfg.en_gate) begin : gen_no_gate_check
    no_gate_idle_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !tbl_wr_valid_o && group_budget_o == '0 && group_levels_o == '0);
  end
`endif

endmodule
