// Sampler cover points across units: pending lines, invalidate, fetch errors, formats, status
// codes and backpressure
module krl_smp_top_cover
  import krl_pkg::*;
  import krl_smp_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgDefault,
    localparam int unsigned NumLines = Cfg.num_lines,
    localparam int unsigned RowW = $clog2(Cfg.num_lines)
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    // Ports
    input logic                                          req_valid_i,
    input logic                                          req_ready_o,
    input logic                                          rsp_valid_o,
    input logic                                          rsp_ready_i,
    input krl_smp_status_e                               rsp_status,
    input logic                                          arvalid_o,
    input logic                                          arready_i,
    input logic                                          rvalid_i,
    input logic                                          rready_o,
    input logic                [AxiRespW-1:0]            rresp_i,
    // Tags and quad FIFO
    input logic                                          entry_push,
    input krl_smp_quad_entry_t                           entry,
    input logic                [NumBanks-1:0]            hit,
    input logic                [NumBanks-1:0]            fill_push,
    input krl_smp_fill_req_t   [NumBanks-1:0]            fill_req,
    input logic                                          invalidate,
    // Fill unit
    input logic                                          reads_at_max,
    input logic                                          done,
    input logic                                          done_error,
    // Data unit
    input logic                [NumLines-1:0]            present,
    input logic                [NumLines-1:0]            error,
    input logic                                          quads_queued,
    input logic                                          head_valid,
    input logic                                          head_lines_ready,
    input logic                                          head_credit_ok,
    input logic                                          head_go,
    input logic                [NumBanks-1:0]            head_line_valid,
    input logic                [NumBanks-1:0][LineW-1:0] head_line,
    input logic                                          texels_valid,
    input krl_smp_texels_t                               texels,
    // Filter
    input logic                                          rsp_queue_full
);

  logic [NumBanks-1:0] pending_hit;
  logic [NumBanks-1:0] failed_read;
  logic [NumBanks-1:0] failed_reread;
  logic [NumLines-1:0] failed_read_q;
  logic retire;
  logic texels_read;
  logic texels_border;

  // Hits on lines whose fill is still outstanding
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      pending_hit[bank] = entry_push && entry.line_valid[bank] && hit[bank] &&
          !present[RowW'(entry.line[bank])];
    end
  end

  // Quads that read a line whose fill failed, and a line read so by a second quad
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      failed_read[bank]   = head_go && head_line_valid[bank] && error[RowW'(head_line[bank])];
      failed_reread[bank] = failed_read[bank] && failed_read_q[RowW'(head_line[bank])];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_read_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (failed_read[bank]) begin
          failed_read_q[RowW'(head_line[bank])] <= 1'b1;
        end
        if (fill_push[bank]) begin
          failed_read_q[RowW'(fill_req[bank].line)] <= 1'b0;
        end
      end
    end
  end

  assign retire = rsp_valid_o && rsp_ready_i;
  assign texels_read = texels_valid && texels.tag.status == KrlSmpStOk && texels.border != '1;
  assign texels_border = texels_valid && texels.tag.status == KrlSmpStOk && texels.border == '1;

  // Sharing and invalidate
  pending_hit_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pending_hit != '0);
  invalidate_queued_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) invalidate && quads_queued);
  invalidate_head_pending_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    invalidate && head_valid && !head_lines_ready);

  // Fetch errors
  read_slverr_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rvalid_i && rready_o && rresp_i == AxiRespSlverr);
  read_decerr_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rvalid_i && rready_o && rresp_i == AxiRespDecerr);
  line_failed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && done_error);
  failed_line_read_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) failed_read != '0);
  failed_line_read_again_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) failed_reread != '0);

  // Formats of quads that read texels
  format_r8_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    texels_read && texels.tag.format == KrlSmpR8);
  format_rg8_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    texels_read && texels.tag.format == KrlSmpRg8);
  format_rgba8_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    texels_read && texels.tag.format == KrlSmpRgba8);
  format_srgba8_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    texels_read && texels.tag.format == KrlSmpSrgba8);

  // A quad of a sample in range whose texels are all border, so it reads no line
  border_only_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) texels_border);

  // Status codes returned
  status_ok_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && rsp_status == KrlSmpStOk);
  status_coord_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && rsp_status == KrlSmpStCoord);
  status_slot_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && rsp_status == KrlSmpStSlot);
  status_fetch_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && rsp_status == KrlSmpStFetch);

  // Backpressure
  request_held_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && !req_ready_o);
  response_stalled_queue_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i && rsp_queue_full);
  head_waits_for_credit_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid && head_lines_ready && !head_credit_ok);
  ar_stalled_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arvalid_o && !arready_i);
  reads_at_max_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reads_at_max);

endmodule
