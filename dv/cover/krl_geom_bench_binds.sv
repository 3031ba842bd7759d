// Cover modules of the FP32 operators of the geometry unit testbench

`define KRL_COVER_CLOCK clk
`define KRL_COVER_RESET rst_n
`include "krl_fp_cover_macros.svh"

// The testbench drives a checked vector on every cycle from the first clock on
`KRL_SOP_COVER(tb_krl_geom, u_sop8_cover, u_sop8.u_sum, cycle != 0);
`KRL_SOP_COVER(tb_krl_geom, u_sop3_cover, u_sop3.u_sum, cycle != 0);
`KRL_SOP_COVER(tb_krl_geom, u_sop2_cover, u_sop2.u_sum, cycle != 0);
`KRL_SOP_COVER(tb_krl_geom, u_sop4p_cover, u_sop4p.u_sum, cycle != 0);
`KRL_MUL_COVER(tb_krl_geom, u_mul_cover, u_mul, cycle != 0);

`undef KRL_SOP_COVER
`undef KRL_MUL_COVER
`undef KRL_COVER_CLOCK
`undef KRL_COVER_RESET
