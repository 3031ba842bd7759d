// Small configuration for the formal proofs
package krl_formal_pkg;
  import krl_pkg::*;

  localparam krl_cfg_t KrlCfgFormal = '{
      num_tags: 8,
      num_warps: 2,
      num_attr_ids: 2,
      num_desc_entries: 4,
      num_groups: 64,
      num_levels: 16,
      en_aniso: 1'b0,
      en_curvature: 1'b0,
      en_gate: 1'b0
  };

endpackage
