// Small sampler configuration for the formal proofs
package krl_smp_formal_pkg;
  import krl_smp_pkg::*;

  // Two sets of two ways in each of the four tag banks, four read IDs with one line slot per
  // set and way each, and a quad FIFO of four
  localparam krl_smp_cfg_t KrlSmpCfgFormal = '{
      num_slots: 16,
      num_lines: 16,
      num_ways: 2,
      quad_depth: 4,
      num_read_ids: 4,
      max_reads: 8,
      rsp_depth: 2,
      addr_w: 48
  };

endpackage
