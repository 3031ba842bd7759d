[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 10

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS krl_pkg.sv krl_formal_pkg.sv krl_lowest_set.sv krl_rr_pick.sv krl_warp_lists.sv krl_warp_lists_formal.sv --top krl_warp_lists_formal
prep -top krl_warp_lists_formal

[files]
../../rtl/krl_pkg.sv
../krl_formal_pkg.sv
../../rtl/krl_lowest_set.sv
../../rtl/krl_rr_pick.sv
../../rtl/krl_warp_lists.sv
krl_warp_lists_formal.sv
