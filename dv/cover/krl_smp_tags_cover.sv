// Sampler tags cover points: a full set and the quad held at the acting stage
module krl_smp_tags_cover
  import krl_smp_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgDefault,
    localparam int unsigned NumSets = smp_sets(Cfg),
    localparam int unsigned NumWays = Cfg.num_ways,
    localparam int unsigned SetW = smp_set_w(Cfg)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             act_valid_q,
    input logic [NumBanks-1:0]              line_valid,
    input logic [NumBanks-1:0]              hit,
    input logic [NumBanks-1:0][   SetW-1:0] act_set_q,
    input logic [NumBanks-1:0][NumWays-1:0] act_equal,
    input logic [ NumWays-1:0]              valid_q     [NumBanks][NumSets],
    input logic [ NumWays-1:0]              stale_q     [NumBanks][NumSets],
    input logic [NumBanks-1:0]              can_alloc,
    input logic [NumBanks-1:0]              fill_full_i,
    input logic [NumBanks-1:0]              bank_ok,
    input logic                             entry_full_i,
    input logic                             go
);

  logic [NumBanks-1:0] miss;
  logic [NumBanks-1:0] stale_key;

  assign miss = act_valid_q ? line_valid & ~hit : '0;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      stale_key[bank] = (act_equal[bank] & valid_q[bank][act_set_q[bank]] &
          stale_q[bank][act_set_q[bank]]) != '0;
    end
  end

  // A miss whose set has every way referenced
  set_all_referenced_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (miss & ~can_alloc) != '0);

  // A miss on a key that a stale line still holds, so the line will be present twice
  stale_key_miss_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (miss & stale_key) != '0);

  // A miss held by its full fill queue
  fill_queue_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (miss & can_alloc & fill_full_i) != '0);

  // A quad that could enter, held by a full quad FIFO
  quad_fifo_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) act_valid_q && &bank_ok && entry_full_i);

  // A quad that misses in all four tag banks and enters
  four_misses_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) go && miss == '1);

endmodule
