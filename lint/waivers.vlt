`verilator_config

// The derivation functions take the whole configuration struct and read one field each
lint_off -rule UNUSEDSIGNAL -file "*rtl/krl_pkg.sv" -match "*function variable*'cfg'*"

// A build without the geometry-LOD gate leaves the query request unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/krl_top.sv" -match "*'query_req_i'*"

// Named configurations are selected by the KRL_CFG define, so each build leaves the others unused
lint_off -rule UNUSEDPARAM -file "*rtl/krl_pkg.sv" -match "*'KrlCfg*"

// Only the sums whose result is carried as a high and low pair read the low part, and only
// the operands of the vertex weights read the tail
lint_off -rule PINCONNECTEMPTY -file "*rtl/*.sv" -match "*'res_lo_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/*.sv" -match "*'res_tail_o'*"

// The testbenches take the FP32 one from the package, and the design uses XfOne
lint_off -rule UNUSEDPARAM -file "*rtl/krl_pkg.sv" -match "*'Fp32One'*"

// The range check of a packed result reads only the exponent of its magnitude
lint_off -rule UNUSEDSIGNAL -file "*rtl/krl_pkg.sv" -match "*function variable*'magnitude'*"
