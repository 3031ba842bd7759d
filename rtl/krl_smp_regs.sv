// Texture sampler APB4 register block
//
// A zero-wait-state APB4 slave with the texture slot table, the invalidate command, the sticky
// response status, four event counters and the size readback. Reads are decoded combinationally
// in the access phase. Slot fields are limited as they are written, so the slot outputs come
// straight from flops.
module krl_smp_regs
  import krl_pkg::*;
  import krl_smp_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgDefault,
    localparam int unsigned NumSlots = Cfg.num_slots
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

    // Slot table and invalidate command
    output krl_smp_slot_t [NumSlots-1:0] slots_o,
    output logic                         invalidate_o,

    // Events to count
    input logic           sample_i,
    input logic           quad_i,
    input logic [BankW:0] lookups_i,
    input logic [BankW:0] misses_i,

    // Response accepted at the port
    input logic            rsp_done_i,
    input krl_smp_status_e rsp_status_i
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned WordAlignW = 2;
  localparam int unsigned SlotIdxW = smp_slot_idx_w(Cfg);
  localparam int unsigned BaseLineW = Cfg.addr_w - LineBytesW;
  localparam int unsigned BaseLoW = ApbDataW - LineBytesW;
  localparam int unsigned BaseHiW = LineAddrW - BaseLoW;
  localparam int unsigned SizeFieldW = 8;
  localparam int unsigned DepthFieldW = 16;

  // Register offsets
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrSizes = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrQueues = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h00c;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrSamples = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrQuads = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrLookups = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrMisses = 12'h02c;
  localparam logic [ApbDataW-1:0] IdValue = 32'h534d_5001;

  // Slot registers: 16 bytes per slot from 0x100, three words each
  localparam int unsigned SlotPageLsb = 8;
  localparam int unsigned SlotPageW = ApbAddrW - SlotPageLsb;
  localparam logic [SlotPageW-1:0] SlotPage = SlotPageW'(1);
  localparam int unsigned SlotFieldLsb = 4;
  localparam int unsigned SlotFieldW = SlotPageLsb - SlotFieldLsb;
  localparam int unsigned SlotWordW = SlotFieldLsb - WordAlignW;
  localparam logic [SlotWordW-1:0] SlotWordCtrl = 2'd0;
  localparam logic [SlotWordW-1:0] SlotWordBaseLo = 2'd1;
  localparam logic [SlotWordW-1:0] SlotWordBaseHi = 2'd2;

  // SLOT_k_CTRL fields
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlWidthLsb = 4;
  localparam int unsigned CtrlHeightLsb = 8;
  localparam int unsigned CtrlLevelsLsb = 12;
  localparam int unsigned CtrlFormatLsb = 16;
  localparam int unsigned CtrlWrapULsb = 18;
  localparam int unsigned CtrlWrapVLsb = 20;
  localparam int unsigned CtrlAnisoLsb = 22;
  localparam int unsigned CtrlMipBit = 25;
  localparam int unsigned FieldW = 2;
  localparam int unsigned InvalidateBit = 0;

  // Status bits
  localparam int unsigned NumStatus = 3;
  localparam int unsigned StatusCoordBit = 0;
  localparam int unsigned StatusSlotBit = 1;
  localparam int unsigned StatusFetchBit = 2;

  // Counters
  localparam int unsigned NumCounts = 4;
  localparam int unsigned CountIdxW = $clog2(NumCounts);
  localparam int unsigned CountSamples = 0;
  localparam int unsigned CountQuads = 1;
  localparam int unsigned CountLookups = 2;
  localparam int unsigned CountMisses = 3;
  localparam int unsigned CountIncW = BankW + 1;
  localparam logic [SmpCountW-1:0] CountMax = '1;

  localparam logic [LogSizeW-1:0] SizeMax = LogSizeW'(LogSizeMax);
  localparam logic [AnisoW-1:0] AnisoMax = AnisoW'(AnisoLog2Max);

  typedef enum logic [3:0] {
    SelNone,
    SelId,
    SelSizes,
    SelQueues,
    SelCtrl,
    SelStatus,
    SelCount,
    SelSlotCtrl,
    SelSlotBaseLo,
    SelSlotBaseHi
  } reg_select_e;

  // Slot fields other than the base
  typedef struct packed {
    logic                 enable;
    logic [LogSizeW-1:0]  log2_width;
    logic [LogSizeW-1:0]  log2_height;
    logic [MipLevelW-1:0] levels;
    krl_smp_format_e      format;
    krl_smp_wrap_e        wrap_u;
    krl_smp_wrap_e        wrap_v;
    logic [AnisoW-1:0]    aniso_log2;
    logic                 mip_linear;
  } slot_ctrl_t;

  // Configuration checks
  if (NumSlots < 1 || NumSlots > 2 ** SlotW || NumSlots != 2 ** SlotIdxW && NumSlots != 1)
  begin : gen_slots_error
    $error("num_slots must be a power of two from 1 to 16");
  end
  if (Cfg.addr_w <= LineBytesW || Cfg.addr_w > SmpAddrMaxW) begin : gen_addr_error
    $error("addr_w must be above 6 and at most 48");
  end
  if (Cfg.num_lines / NumBanks >= 2 ** SizeFieldW || Cfg.num_ways >= 2 ** SizeFieldW
      || Cfg.max_reads >= 2 ** SizeFieldW || Cfg.num_read_ids >= 2 ** SizeFieldW
      || Cfg.rsp_depth >= 2 ** SizeFieldW || Cfg.quad_depth >= 2 ** DepthFieldW)
  begin : gen_readback_error
    $error("a size does not fit its SIZES or QUEUES field");
  end

  logic                                       ready_q;
  logic                                       access;
  logic                                       wr;
  reg_select_e                                reg_select;
  logic        [ SlotIdxW-1:0]                slot_index;
  logic        [CountIdxW-1:0]                count_index;
  logic        [ ApbDataW-1:0]                strobe_mask;
  logic        [ ApbDataW-1:0]                write_data;
  logic        [ ApbDataW-1:0]                rdata;
  logic        [ ApbDataW-1:0]                sizes_value;
  logic        [ ApbDataW-1:0]                queues_value;

  slot_ctrl_t  [ NumSlots-1:0]                ctrl_q;
  logic        [ NumSlots-1:0][BaseLineW-1:0] base_q;
  logic        [LineAddrW-1:0]                base_line;
  logic        [ ApbDataW-1:0]                ctrl_word;
  slot_ctrl_t                                 ctrl_new;
  logic        [LineAddrW-1:0]                base_new;
  logic                                       invalidate_q;
  logic        [NumStatus-1:0]                status_q;
  logic        [NumStatus-1:0]                status_set;
  logic        [NumCounts-1:0][CountIncW-1:0] count_inc;
  logic        [SmpCountW-1:0]                count_q      [NumCounts];
  logic        [  SmpCountW:0]                count_sum    [NumCounts];

  // Merge the strobed bytes of the write data into a register's current value
  function automatic logic [ApbDataW-1:0] merge_bytes(
      logic [ApbDataW-1:0] old_value, logic [ApbDataW-1:0] new_value, logic [ApbDataW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // SLOT_k_CTRL layout
  function automatic logic [ApbDataW-1:0] pack_ctrl(slot_ctrl_t ctrl);
    logic [ApbDataW-1:0] word;
    word = '0;
    word[CtrlEnableBit] = ctrl.enable;
    word[CtrlWidthLsb+:LogSizeW] = ctrl.log2_width;
    word[CtrlHeightLsb+:LogSizeW] = ctrl.log2_height;
    word[CtrlLevelsLsb+:MipLevelW] = ctrl.levels;
    word[CtrlFormatLsb+:FieldW] = ctrl.format;
    word[CtrlWrapULsb+:FieldW] = ctrl.wrap_u;
    word[CtrlWrapVLsb+:FieldW] = ctrl.wrap_v;
    word[CtrlAnisoLsb+:AnisoW] = ctrl.aniso_log2;
    word[CtrlMipBit] = ctrl.mip_linear;
    return word;
  endfunction

  // Limit the fields of a written SLOT_k_CTRL word
  // The level limit follows the limited sizes of the same word, so a write that changes the
  // sizes and the level count together is limited against the new sizes.
  function automatic slot_ctrl_t limit_ctrl(logic [ApbDataW-1:0] word);
    slot_ctrl_t                 ctrl;
    logic       [MipLevelW-1:0] levels_max;
    ctrl.enable = word[CtrlEnableBit];
    ctrl.log2_width = word[CtrlWidthLsb+:LogSizeW];
    ctrl.log2_height = word[CtrlHeightLsb+:LogSizeW];
    ctrl.levels = word[CtrlLevelsLsb+:MipLevelW];
    ctrl.format = krl_smp_format_e'(word[CtrlFormatLsb+:FieldW]);
    ctrl.wrap_u = krl_smp_wrap_e'(word[CtrlWrapULsb+:FieldW]);
    ctrl.wrap_v = krl_smp_wrap_e'(word[CtrlWrapVLsb+:FieldW]);
    ctrl.aniso_log2 = word[CtrlAnisoLsb+:AnisoW];
    ctrl.mip_linear = word[CtrlMipBit];

    if (ctrl.log2_width > SizeMax) ctrl.log2_width = SizeMax;
    if (ctrl.log2_height > SizeMax) ctrl.log2_height = SizeMax;
    if (ctrl.aniso_log2 > AnisoMax) ctrl.aniso_log2 = AnisoMax;

    levels_max = (ctrl.log2_width > ctrl.log2_height ? ctrl.log2_width : ctrl.log2_height) + 1'b1;
    if (ctrl.levels == '0) begin
      ctrl.levels = MipLevelW'(1);
    end else if (ctrl.levels > levels_max) begin
      ctrl.levels = levels_max;
    end
    return ctrl;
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
      strobe_mask[b*ByteW+:ByteW] = {ByteW{pstrb_i[b]}};
    end
  end

  assign write_data  = pwdata_i & strobe_mask;

  // Address decode
  assign slot_index  = SlotIdxW'(paddr_i[SlotFieldLsb+:SlotFieldW]);
  assign count_index = paddr_i[WordAlignW+:CountIdxW];

  always_comb begin
    reg_select = SelNone;
    if (paddr_i[WordAlignW-1:0] == '0) begin
      unique case (paddr_i)
        AddrId:      reg_select = SelId;
        AddrSizes:   reg_select = SelSizes;
        AddrQueues:  reg_select = SelQueues;
        AddrCtrl:    reg_select = SelCtrl;
        AddrStatus:  reg_select = SelStatus;
        AddrSamples: reg_select = SelCount;
        AddrQuads:   reg_select = SelCount;
        AddrLookups: reg_select = SelCount;
        AddrMisses:  reg_select = SelCount;
        default: begin
          if (paddr_i[SlotPageLsb+:SlotPageW] == SlotPage
              && 32'(paddr_i[SlotFieldLsb+:SlotFieldW]) < NumSlots) begin
            unique case (paddr_i[WordAlignW+:SlotWordW])
              SlotWordCtrl:   reg_select = SelSlotCtrl;
              SlotWordBaseLo: reg_select = SelSlotBaseLo;
              SlotWordBaseHi: reg_select = SelSlotBaseHi;
              default:        reg_select = SelNone;
            endcase
          end
        end
      endcase
    end
  end

  // Read data
  assign sizes_value = {
    SizeFieldW'(Cfg.max_reads),
    SizeFieldW'(NumSlots),
    SizeFieldW'(Cfg.num_ways),
    SizeFieldW'(Cfg.num_lines / NumBanks)
  };
  assign queues_value = {
    SizeFieldW'(Cfg.rsp_depth), SizeFieldW'(Cfg.num_read_ids), DepthFieldW'(Cfg.quad_depth)
  };
  assign ctrl_word = pack_ctrl(ctrl_q[slot_index]);
  assign base_line = LineAddrW'(base_q[slot_index]);

  always_comb begin
    rdata = '0;
    unique case (reg_select)
      SelId:         rdata = IdValue;
      SelSizes:      rdata = sizes_value;
      SelQueues:     rdata = queues_value;
      SelStatus:     rdata = ApbDataW'(status_q);
      SelCount:      rdata = count_q[count_index];
      SelSlotCtrl:   rdata = ctrl_word;
      SelSlotBaseLo: rdata = {base_line[BaseLoW-1:0], LineBytesW'(0)};
      SelSlotBaseHi: rdata = ApbDataW'(base_line[BaseLoW+:BaseHiW]);
      default:       rdata = '0;
    endcase
  end

  assign prdata_o  = access && !pwrite_i ? rdata : '0;
  assign pslverr_o = access && reg_select == SelNone;

  // Slot table
  assign ctrl_new  = limit_ctrl(merge_bytes(ctrl_word, pwdata_i, strobe_mask));

  always_comb begin
    base_new = base_line;
    if (reg_select == SelSlotBaseLo) begin
      base_new[BaseLoW-1:0] = BaseLoW'(merge_bytes({base_line[BaseLoW-1:0], LineBytesW'(0)},
                                                   pwdata_i, strobe_mask) >> LineBytesW);
    end else begin
      base_new[BaseLoW+:BaseHiW] =
          BaseHiW'(merge_bytes(ApbDataW'(base_line[BaseLoW+:BaseHiW]), pwdata_i, strobe_mask));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
      base_q <= '0;
    end else if (wr) begin
      unique case (reg_select)
        SelSlotCtrl:                  ctrl_q[slot_index] <= ctrl_new;
        SelSlotBaseLo, SelSlotBaseHi: base_q[slot_index] <= BaseLineW'(base_new);
        default:                      ;
      endcase
    end
  end

  if (BaseLineW < LineAddrW) begin : gen_unused_base
    logic unused_base;
    assign unused_base = ^base_new[LineAddrW-1:BaseLineW];
  end

  for (genvar k = 0; k < NumSlots; k++) begin : gen_slot_out
    assign slots_o[k].enable      = ctrl_q[k].enable;
    assign slots_o[k].base_line   = LineAddrW'(base_q[k]);
    assign slots_o[k].log2_width  = ctrl_q[k].log2_width;
    assign slots_o[k].log2_height = ctrl_q[k].log2_height;
    assign slots_o[k].levels      = ctrl_q[k].levels;
    assign slots_o[k].format      = ctrl_q[k].format;
    assign slots_o[k].wrap_u      = ctrl_q[k].wrap_u;
    assign slots_o[k].wrap_v      = ctrl_q[k].wrap_v;
    assign slots_o[k].aniso_log2  = ctrl_q[k].aniso_log2;
    assign slots_o[k].mip_linear  = ctrl_q[k].mip_linear;
  end

  // Invalidate command
  // The pulse comes from a flop, so the tags see it in the cycle after the write completes.
  // Unstrobed bytes count as zero here and in STATUS, so a write without byte 0 does nothing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      invalidate_q <= 1'b0;
    end else begin
      invalidate_q <= wr && reg_select == SelCtrl && write_data[InvalidateBit];
    end
  end

  assign invalidate_o = invalidate_q;

  // Response status
  always_comb begin
    status_set = '0;
    if (rsp_done_i) begin
      unique case (rsp_status_i)
        KrlSmpStCoord: status_set[StatusCoordBit] = 1'b1;
        KrlSmpStSlot:  status_set[StatusSlotBit] = 1'b1;
        KrlSmpStFetch: status_set[StatusFetchBit] = 1'b1;
        default:       ;
      endcase
    end
  end

  // Counter increments
  always_comb begin
    count_inc = '0;
    count_inc[CountSamples] = CountIncW'(sample_i);
    count_inc[CountQuads] = CountIncW'(quad_i);
    count_inc[CountLookups] = lookups_i;
    count_inc[CountMisses] = misses_i;
  end

  for (genvar k = 0; k < NumCounts; k++) begin : gen_count_sum
    assign count_sum[k] = {1'b0, count_q[k]} + (SmpCountW + 1)'(count_inc[k]);
  end

  // Status and counters
  // A response's set wins over a clear in STATUS, and a clear wins over a count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      for (int unsigned k = 0; k < NumCounts; k++) begin
        count_q[k] <= '0;
      end
    end else begin
      if (wr && reg_select == SelStatus) begin
        status_q <= (status_q & ~write_data[NumStatus-1:0]) | status_set;
      end else begin
        status_q <= status_q | status_set;
      end
      for (int unsigned k = 0; k < NumCounts; k++) begin
        if (wr && reg_select == SelCount && count_index == CountIdxW'(k)) begin
          count_q[k] <= '0;
        end else if (count_sum[k][SmpCountW]) begin
          count_q[k] <= CountMax;
        end else begin
          count_q[k] <= count_sum[k][SmpCountW-1:0];
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic slot_write;

  assign slot_write = wr && reg_select inside {SelSlotCtrl, SelSlotBaseLo, SelSlotBaseHi};

  ready_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o && !pslverr_o);
  ready_after_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o == $past(rst_ni));
  response_in_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !access |-> prdata_o == '0 && !pslverr_o);
  read_data_on_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pwrite_i |-> prdata_o == '0);
  invalidate_after_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invalidate_o |-> $past(
      wr && reg_select == SelCtrl && !pslverr_o
  ));
  invalidate_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr && reg_select == SelCtrl && pwdata_i[InvalidateBit] && pstrb_i[0] |=> invalidate_o);
  slots_on_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_write |=> $stable(slots_o));
  status_coord_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_done_i && rsp_status_i == KrlSmpStCoord |=> status_q[StatusCoordBit]);
  status_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_done_i && rsp_status_i == KrlSmpStSlot |=> status_q[StatusSlotBit]);
  status_fetch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_done_i && rsp_status_i == KrlSmpStFetch |=> status_q[StatusFetchBit]);
  status_sticky_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wr && reg_select == SelStatus) |=> (status_q & $past(
      status_q
  )) == $past(
      status_q
  ));
  setup_before_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ));

  for (genvar k = 0; k < NumCounts; k++) begin : gen_count_check
    count_saturates_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q[k] == CountMax && !(wr && reg_select == SelCount && count_index == CountIdxW'(k))
      |=> count_q[k] == CountMax);
    count_clear_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr && reg_select == SelCount && count_index == CountIdxW'(k) |=> count_q[k] == '0);
  end

  // A slot's fields are limited from its first CTRL write on, and all zero before it
  for (genvar k = 0; k < NumSlots; k++) begin : gen_slot_check
    slot_sizes_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slots_o[k].log2_width <= SizeMax && slots_o[k].log2_height <= SizeMax
      && slots_o[k].aniso_log2 <= AnisoMax);
    slot_levels_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slots_o[k].levels != '0 || ctrl_q[k] == '0) && 32'(slots_o[k].levels) <= LevelsMax);
    slot_levels_max_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(slots_o[k].levels) <= 32'(slots_o[k].log2_width > slots_o[k].log2_height ?
        slots_o[k].log2_width : slots_o[k].log2_height) + 1);
    slot_base_width_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      LineAddrW'(BaseLineW'(slots_o[k].base_line)) == slots_o[k].base_line);
  end
`endif

endmodule
