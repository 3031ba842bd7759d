`verilator_config

// The sampler imports krl_pkg for its FP32, AXI and APB constants alone
lint_off -rule UNUSEDPARAM -file "*rtl/krl_pkg.sv"

// The derivation functions take the whole configuration struct and read one field each
lint_off -rule UNUSEDSIGNAL -file "*rtl/krl_smp_pkg.sv" -match "*function variable*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/krl_pkg.sv" -match "*function variable*'cfg'*"
