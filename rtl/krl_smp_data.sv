// Quad FIFO and texel data banks
//
// Quads from the tags wait in a RAM FIFO, and the head quad leaves once every line it uses is
// present and, for the last quad of a sample, the filter has a response slot free. It then reads
// its texels from the four data banks in one clock, drops its line references and goes to the
// filter two clocks later. The fill unit writes each line into the banks as half rows and marks
// it present, with or without a fetch error, at its last beat.
module krl_smp_data
  import krl_pkg::*;
  import krl_smp_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgDefault
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Quads from the tags
    input  logic                entry_push_i,
    input  krl_smp_quad_entry_t entry_i,
    output logic                entry_full_o,

    // Bank writes and line done from the fill unit
    input logic                               wr_en_i,
    input logic [   LineW-1:0]                wr_line_i,
    input logic                               wr_half_i,
    input logic [NumBanks-1:0][BankHalfW-1:0] wr_data_i,
    input logic                               done_i,
    input logic [   LineW-1:0]                done_line_i,
    input logic                               done_error_i,

    // Line allocations
    input logic              [NumBanks-1:0] fill_push_i,
    input krl_smp_fill_req_t [NumBanks-1:0] fill_req_i,

    // References dropped
    output logic [NumBanks-1:0]            release_valid_o,
    output logic [NumBanks-1:0][LineW-1:0] release_line_o,

    // Texels to the filter
    output logic            out_valid_o,
    output krl_smp_texels_t out_o,
    input  logic            credit_i
);

  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned QuadDepth = Cfg.quad_depth;
  localparam int unsigned RspDepth = Cfg.rsp_depth;
  localparam int unsigned RowW = $clog2(NumLines);
  localparam int unsigned QuadPtrW = $clog2(QuadDepth);
  localparam int unsigned QuadCountW = $clog2(QuadDepth + 1);
  localparam int unsigned CreditW = $clog2(RspDepth + 1);
  localparam int unsigned EntryBits = $bits(krl_smp_quad_entry_t);
  localparam int unsigned MaskW = 4;
  localparam int unsigned HalfLanes = MaskW / 2;
  localparam int unsigned ByteW = 8;
  localparam int unsigned HalfW = TexelW / 2;
  localparam logic [QuadPtrW-1:0] LastQuadPtr = QuadPtrW'(QuadDepth - 1);

  // One quad read from the banks, on its way to the filter
  typedef struct packed {
    krl_smp_quad_tag_t                 tag;
    logic [QuadTexels-1:0]             border;
    logic [SubW-1:0]                   frac_u;
    logic [SubW-1:0]                   frac_v;
    logic [QuadTexels-1:0]             read;
    logic [QuadTexels-1:0][BankW-1:0]  data_bank;
    logic [QuadTexels-1:0][EntryW-1:0] entry;
    krl_smp_texel_e                    texel_size;
  } read_quad_t;

  // Configuration checks
  if (NumLines != 2 ** RowW || NumLines < NumBanks || NumLines > 2 ** LineW) begin : gen_bad_lines
    $error("krl_smp_data: num_lines must be a power of two from 4 to 128");
  end
  if (QuadDepth < 2 || RspDepth < 1) begin : gen_bad_depth
    $error("krl_smp_data: quad_depth must be at least 2 and rsp_depth at least 1");
  end

  // A build with fewer lines than a slot can name leaves the slot's top bits at zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RowW-1:0] line_row(logic [LineW-1:0] line);
    return RowW'(line);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Write stage
  //
  // The beat select fans out to every mask pin of the bank macros, so each bank gets its own
  // registered copy of the write, and each mask lane drives 32 pins. The done of the line's
  // last beat is registered with it, so a line turns present once its last write has landed.
  logic [NumBanks-1:0] write_en_q;
  logic [NumBanks-1:0][RowW-1:0] write_row_q;
  logic [NumBanks-1:0][MaskW-1:0] write_mask_q;
  logic [NumBanks-1:0][BankHalfW-1:0] write_data_q;
  logic done_q;
  logic [LineW-1:0] done_line_q;
  logic done_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_en_q <= '0;
      done_q     <= 1'b0;
    end else begin
      write_en_q <= {NumBanks{wr_en_i}};
      done_q     <= done_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      write_row_q[bank]  <= line_row(wr_line_i);
      write_mask_q[bank] <= {{HalfLanes{wr_half_i}}, {HalfLanes{!wr_half_i}}};
      write_data_q[bank] <= wr_data_i[bank];
    end
    done_line_q  <= done_line_i;
    done_error_q <= done_error_i;
  end

  // Present and error bits per line
  //
  // A line is allocated again only once no queued quad holds it, and a quad holds its line until
  // it has read it, which needs the present bit of the fill's last beat. So every write of a
  // line's previous fill has landed before the allocation clears the bit, and a clear never
  // meets a done of the same line.
  logic [NumLines-1:0] present_q;
  logic [NumLines-1:0] error_q;
  logic [NumLines-1:0] line_clear;

  always_comb begin
    line_clear = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (fill_push_i[bank]) begin
        line_clear[line_row(fill_req_i[bank].line)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
      error_q   <= '0;
    end else begin
      present_q <= present_q & ~line_clear;
      error_q   <= error_q & ~line_clear;
      if (done_q) begin
        present_q[line_row(done_line_q)] <= 1'b1;
        error_q[line_row(done_line_q)]   <= done_error_q;
      end
    end
  end

  // Quad FIFO
  //
  // The RAM output holds the next quad (staged) and the head sits in flops, so one quad can
  // leave every clock. A quad pushed into an empty FIFO goes straight to the head.
  logic                                 ram_push;
  logic                                 ram_pop;
  logic                [  QuadPtrW-1:0] ram_wr_ptr_q;
  logic                [  QuadPtrW-1:0] ram_rd_ptr_q;
  logic                [QuadCountW-1:0] ram_count_q;
  logic                [QuadCountW-1:0] held_q;
  logic                                 staged_valid_q;
  krl_smp_quad_entry_t                  staged_entry;
  logic                                 staged_to_head;
  logic                                 head_valid_q;
  krl_smp_quad_entry_t                  head_q;
  logic                                 head_load;
  logic                                 head_go;
  logic                                 bypass;

  assign staged_to_head = staged_valid_q && head_load;
  assign bypass = entry_push_i && head_load && !staged_valid_q && (ram_count_q == '0);
  assign ram_push = entry_push_i && !bypass;
  assign ram_pop = (ram_count_q != '0) && (!staged_valid_q || staged_to_head);
  assign entry_full_o = held_q == QuadCountW'(QuadDepth);

  krl_ram_1r1w #(
      .Depth(QuadDepth),
      .Width(EntryBits)
  ) u_quad_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ram_push),
      .wr_addr_i(ram_wr_ptr_q),
      .wr_data_i(entry_i),
      .rd_en_i  (ram_pop),
      .rd_addr_i(ram_rd_ptr_q),
      .rd_data_o(staged_entry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_wr_ptr_q   <= '0;
      ram_rd_ptr_q   <= '0;
      ram_count_q    <= '0;
      held_q         <= '0;
      staged_valid_q <= 1'b0;
      head_valid_q   <= 1'b0;
      head_q         <= '0;
    end else begin
      if (ram_push) begin
        ram_wr_ptr_q <= ram_wr_ptr_q == LastQuadPtr ? '0 : ram_wr_ptr_q + 1'b1;
      end
      if (ram_pop) begin
        ram_rd_ptr_q <= ram_rd_ptr_q == LastQuadPtr ? '0 : ram_rd_ptr_q + 1'b1;
      end
      if (ram_push && !ram_pop) begin
        ram_count_q <= ram_count_q + 1'b1;
      end else if (ram_pop && !ram_push) begin
        ram_count_q <= ram_count_q - 1'b1;
      end
      if (entry_push_i && !head_go) begin
        held_q <= held_q + 1'b1;
      end else if (head_go && !entry_push_i) begin
        held_q <= held_q - 1'b1;
      end
      if (ram_pop) begin
        staged_valid_q <= 1'b1;
      end else if (staged_to_head) begin
        staged_valid_q <= 1'b0;
      end
      if (head_load) begin
        head_valid_q <= staged_valid_q || bypass;
        if (staged_valid_q) begin
          head_q <= staged_entry;
        end else if (bypass) begin
          head_q <= entry_i;
        end
      end
    end
  end

  // Head quad
  logic [  NumBanks-1:0] line_ready;
  logic [  NumBanks-1:0] line_error;
  logic                  lines_ready;
  logic                  fetch_error;
  logic [   CreditW-1:0] credits_q;
  logic                  credit_ok;
  logic                  take_credit;
  logic [QuadTexels-1:0] texel_read;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      line_ready[bank] = !head_q.line_valid[bank] || present_q[line_row(head_q.line[bank])];
      line_error[bank] = head_q.line_valid[bank] && error_q[line_row(head_q.line[bank])];
    end
    for (int unsigned t = 0; t < QuadTexels; t++) begin
      texel_read[t] = !head_q.texels.border[t] && head_q.line_valid[head_q.texels.tag_bank[t]];
    end
  end

  assign lines_ready = &line_ready;
  assign fetch_error = |line_error;
  assign credit_ok = !head_q.tag.last || (credits_q != '0);
  assign head_go = head_valid_q && lines_ready && credit_ok;
  assign head_load = !head_valid_q || head_go;
  assign take_credit = head_go && head_q.tag.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CreditW'(RspDepth);
    end else if (credit_i && !take_credit) begin
      credits_q <= credits_q + 1'b1;
    end else if (take_credit && !credit_i) begin
      credits_q <= credits_q - 1'b1;
    end
  end

  // Reference release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= '0;
      release_line_o  <= '0;
    end else begin
      release_valid_o <= head_go ? head_q.line_valid : '0;
      if (head_go) begin
        release_line_o <= head_q.line;
      end
    end
  end

  // Data bank reads
  //
  // Two texels of a quad in one data bank are the same texel, so each bank takes the line of
  // the lowest texel that reads it.
  logic [NumBanks-1:0]               bank_rd_en;
  logic [NumBanks-1:0][    RowW-1:0] bank_rd_row;
  logic [NumBanks-1:0][BankRowW-1:0] bank_rd_data;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      bank_rd_en[bank]  = 1'b0;
      bank_rd_row[bank] = '0;
      for (int t = QuadTexels - 1; t >= 0; t--) begin
        if (texel_read[t] && head_q.texels.data_bank[t] == BankW'(bank)) begin
          bank_rd_en[bank]  = head_go;
          bank_rd_row[bank] = line_row(head_q.line[head_q.texels.tag_bank[t]]);
        end
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    krl_ram_1r1w_mask #(
        .Depth(NumLines),
        .Width(BankRowW),
        .MaskW(MaskW)
    ) u_bank_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (write_en_q[bank]),
        .wr_addr_i(write_row_q[bank]),
        .wr_data_i({write_data_q[bank], write_data_q[bank]}),
        .wr_mask_i(write_mask_q[bank]),
        .rd_en_i  (bank_rd_en[bank]),
        .rd_addr_i(bank_rd_row[bank]),
        .rd_data_o(bank_rd_data[bank])
    );
  end

  // Read stage
  logic       read_valid_q;
  read_quad_t read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_q       <= '0;
    end else begin
      read_valid_q <= head_go;
      if (head_go) begin
        read_q.tag        <= head_q.tag;
        read_q.border     <= head_q.texels.border;
        read_q.frac_u     <= head_q.texels.frac_u;
        read_q.frac_v     <= head_q.texels.frac_v;
        read_q.read       <= texel_read;
        read_q.data_bank  <= head_q.texels.data_bank;
        read_q.entry      <= head_q.texels.entry;
        read_q.texel_size <= smp_texel_size(head_q.tag.format);
        if (fetch_error && head_q.tag.status == KrlSmpStOk) begin
          read_q.tag.status <= KrlSmpStFetch;
        end
      end
    end
  end

  // Texel select: s bytes at byte entry * s of the bank row
  logic [QuadTexels-1:0][TexelW-1:0] texel;

  always_comb begin
    for (int unsigned t = 0; t < QuadTexels; t++) begin
      logic [BankRowW-1:0] row;
      row = bank_rd_data[read_q.data_bank[t]];
      case (read_q.texel_size)
        KrlSmpTexel1: texel[t] = TexelW'(row[read_q.entry[t]*ByteW+:ByteW]);
        KrlSmpTexel2: texel[t] = TexelW'(row[read_q.entry[t][EntryW-2:0]*HalfW+:HalfW]);
        default:      texel[t] = row[read_q.entry[t][EntryW-3:0]*TexelW+:TexelW];
      endcase
      if (!read_q.read[t]) begin
        texel[t] = '0;
      end
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_o       <= '0;
    end else begin
      out_valid_o <= read_valid_q;
      if (read_valid_q) begin
        out_o.tag    <= read_q.tag;
        out_o.border <= read_q.border;
        out_o.frac_u <= read_q.frac_u;
        out_o.frac_v <= read_q.frac_v;
        out_o.texel  <= texel;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned BankLines = NumLines / NumBanks;
  localparam int unsigned RefW = 32;

  // Queued references and reads in flight per line
  logic [NumLines-1:0][RefW-1:0] refs_q;
  logic [NumLines-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refs_q    <= '0;
      pending_q <= '0;
    end else begin
      for (int unsigned line = 0; line < NumLines; line++) begin
        logic [RefW-1:0] count;
        count = refs_q[line];
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          if (entry_push_i && entry_i.line_valid[bank] && line_row(
                  entry_i.line[bank]
              ) == RowW'(line)) begin
            count = count + 1;
          end
          if (head_go && head_q.line_valid[bank] && line_row(
                  head_q.line[bank]
              ) == RowW'(line)) begin
            count = count - 1;
          end
        end
        refs_q[line] <= count;
      end
      pending_q <= pending_q | line_clear;
      if (done_q) begin
        pending_q[line_row(done_line_q)] <= 1'b0;
      end
    end
  end

  push_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_push_i |-> !entry_full_o);
  held_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(held_q) <= QuadDepth &&
      32'(held_q) == 32'(ram_count_q) + 32'(staged_valid_q) + 32'(head_valid_q));
  credits_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(credits_q) + 32'(credit_i) <= RspDepth + 32'(take_credit));
  head_present_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_go |-> (head_q.line_valid & ~line_ready) == '0);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_line_checks
    entry_line_bank_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_push_i && entry_i.line_valid[bank] |->
        32'(entry_i.line[bank]) / BankLines == bank);
    alloc_unreferenced_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill_push_i[bank] |-> refs_q[line_row(
        fill_req_i[bank].line
    )] == '0 && !pending_q[line_row(
        fill_req_i[bank].line
    )]);
    alloc_not_done_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_push_i[bank] && done_q |-> fill_req_i[bank].line != done_line_q);
  end

  done_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> pending_q[line_row(
      done_line_q
  )]);
  write_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_en_q[0] |-> pending_q[write_row_q[0]] && !present_q[write_row_q[0]]);

  // Texels that share a data bank are one texel
  for (genvar a = 0; a < QuadTexels; a++) begin : gen_texel_checks
    texel_entry_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_q && texel_read[a] |->
        32'(head_q.texels.entry[a]) < (BankRowW / ByteW >> smp_texel_size(
        head_q.tag.format
    )));
    texel_line_valid_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_q && head_q.tag.status == KrlSmpStOk && !head_q.texels.border[a] |->
        head_q.line_valid[head_q.texels.tag_bank[a]]);
    for (genvar b = a + 1; b < QuadTexels; b++) begin : gen_pair
      same_bank_same_texel_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_go && texel_read[a] && texel_read[b] &&
          head_q.texels.data_bank[a] == head_q.texels.data_bank[b] |->
          head_q.texels.tag_bank[a] == head_q.texels.tag_bank[b] &&
          head_q.texels.entry[a] == head_q.texels.entry[b]);
    end
  end
`endif

endmodule
