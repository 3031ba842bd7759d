// Top-level cover points: queries against gate register writes
module krl_top_cover
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                query_valid_i,
    input logic                query_ready_o,
    input logic                psel_i,
    input logic                penable_i,
    input logic                pwrite_i,
    input logic                pready_o,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic                tbl_wr_valid
);

  localparam logic [ApbAddrW-1:0] GroupSpan = ApbAddrW'(Cfg.num_groups * ApbStrbW);

  logic query_take;
  logic group_write;

  assign query_take = query_valid_i && query_ready_o;
  assign group_write = psel_i && penable_i && pready_o && pwrite_i
      && ((paddr_i >= RegGroupBudget && paddr_i < RegGroupBudget + GroupSpan)
      || (paddr_i >= RegGroupLevels && paddr_i < RegGroupLevels + GroupSpan));

  // Query in the cycle of the write
  query_at_group_write_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) query_take && group_write);
  query_at_table_write_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) query_take && tbl_wr_valid);

endmodule
