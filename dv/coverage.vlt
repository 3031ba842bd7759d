`verilator_config
// Count the design and the cover points, not the testbench code
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
