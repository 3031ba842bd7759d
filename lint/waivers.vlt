`verilator_config

// The derivation functions take the whole configuration struct and read one field each
lint_off -rule UNUSEDSIGNAL -file "*rtl/krl_pkg.sv" -match "*function variable*'cfg'*"

// The query port is tied off until the geometry-LOD gate is built
lint_off -rule UNUSEDSIGNAL -file "*rtl/krl_top.sv" -match "*'query_valid_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/krl_top.sv" -match "*'query_req_i'*"
