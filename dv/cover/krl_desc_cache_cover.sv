// Descriptor cache cover points
module krl_desc_cache_cover
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    localparam int unsigned NumEntries = Cfg.num_desc_entries,
    localparam int unsigned PinW = $clog2(Cfg.num_tags + 1),
    localparam int unsigned DescIdW = desc_idx_w(Cfg)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  act_valid_q,
    input logic                  act_found,
    input logic                  act_merge,
    input logic                  act_alloc,
    input logic [NumEntries-1:0] allocatable,
    input logic [NumEntries-1:0] is_valid,
    input logic [NumEntries-1:0] live,
    input logic [NumEntries-1:0] stale_q,
    input logic [NumEntries-1:0] inv_match,
    input logic                  inv_valid_q,
    input logic                  inv_all_q,
    input logic [      PinW-1:0] pins_q      [NumEntries],
    input logic                  base_write_i,
    input logic                  fill_valid_q,
    input logic                  fill_err_q,
    input logic [   DescIdW-1:0] fill_id_q,
    input logic                  fill_full
);

  // The allocation pin plus at least one merge
  localparam logic [PinW-1:0] MergedPins = PinW'(2);

  logic [NumEntries-1:0] pending;
  logic [NumEntries-1:0] merged_pending;
  logic [NumEntries-1:0] pinned_or_pending;

  // Only an entry that is not invalid can be live or stale
  assign pending = (live | stale_q) & ~is_valid;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      merged_pending[e] = pending[e] && pins_q[e] >= MergedPins;
      pinned_or_pending[e] = pins_q[e] != '0 || pending[e];
    end
  end

  // Lookups
  merge_onto_fill_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) act_merge);
  every_entry_busy_with_miss_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    act_valid_q && !act_found && allocatable == '0 && pinned_or_pending == '1);
  base_write_at_alloc_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) act_alloc && base_write_i);

  // Invalidates against merged waiters
  invalidate_tex_merged_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_q && !inv_all_q && (inv_match & merged_pending) != '0);
  invalidate_all_merged_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_q && inv_all_q && merged_pending != '0);

  // Fills
  fill_error_merged_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_q && fill_err_q && merged_pending[fill_id_q]);
  fill_queue_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_full);

endmodule
