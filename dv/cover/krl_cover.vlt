`verilator_config

// Coverage counts the RTL and the cover modules, not the testbench
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
