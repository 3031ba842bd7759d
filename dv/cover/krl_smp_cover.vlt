`verilator_config

// Coverage counts the sampler's RTL and its cover modules, not the testbench
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/smp_tb/*"
