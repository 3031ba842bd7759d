// Sampler probe generator cover points: probe counts, footprints, coordinates and level clamps
module krl_smp_probe_cover
  import krl_smp_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            a_load,
    input logic                            main_valid_q,
    input krl_smp_status_e                 status,
    input logic            [   AnisoW-1:0] probes_log2,
    input logic                            probes_capped,
    input logic                            lod_below_minor,
    input logic                            coord_huge,
    input logic                            b_load,
    input logic                            a_valid_q,
    input krl_smp_status_e                 a_status,
    input logic            [   AnisoW-1:0] a_probes_log2,
    input logic            [MipLevelW-1:0] a_last_level,
    input logic                            level_below,
    input logic                            level_above
);

  logic counted;
  logic placed;

  // A sample with status OK, once as it leaves each stage
  assign counted = a_load && main_valid_q && status == KrlSmpStOk;
  assign placed  = b_load && a_valid_q && a_status == KrlSmpStOk;

  // Probe counts
  probes_1_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) counted && probes_log2 == 3'd0);
  probes_2_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) counted && probes_log2 == 3'd1);
  probes_4_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) counted && probes_log2 == 3'd2);
  probes_8_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) counted && probes_log2 == 3'd3);
  probes_16_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) counted && probes_log2 == 3'd4);
  probes_capped_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) counted && probes_capped);
  lod_below_minor_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) counted && lod_below_minor);

  // u or v of magnitude 2^25 or more, beyond the window that forms the centre
  coord_huge_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) counted && coord_huge);

  // Probe level clamped at each end, and 16 probes on a one-level texture
  level_clamp_low_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) placed && level_below);
  level_clamp_high_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) placed && level_above);
  level_clamp_one_level_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    placed && level_above && a_last_level == '0 && a_probes_log2 == 3'd4);

endmodule
