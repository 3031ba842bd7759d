[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS krl_pkg.sv krl_formal_pkg.sv krl_ram_1r1w_mask.sv krl_ram_1r1w.sv krl_fifo.sv krl_lowest_set.sv krl_rr_pick.sv krl_warp_lists.sv krl_rob.sv krl_warp_lists_invariants.sv krl_rob_formal.sv --top krl_rob_formal
prep -top krl_rob_formal

[files]
../../rtl/krl_pkg.sv
../krl_formal_pkg.sv
../../rtl/krl_ram_1r1w_mask.sv
../../rtl/krl_ram_1r1w.sv
../../rtl/krl_fifo.sv
../../rtl/krl_lowest_set.sv
../../rtl/krl_rr_pick.sv
../../rtl/krl_warp_lists.sv
../../rtl/krl_rob.sv
../warp_lists/krl_warp_lists_invariants.sv
krl_rob_formal.sv
