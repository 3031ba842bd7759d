# Krump-LOD timing constraints, one 400 MHz clock (ASAP7 times in ps)

set clk_name clk_i
set clk_period 2500

create_clock -name $clk_name -period $clk_period [get_ports clk_i]

# Port budgets
# The neighbours (traversal, texture unit, AXI interconnect, APB bridge) get
# 30% of the cycle for their own logic and wire on either side of our ports.
# The minimum assumes at least a clock-to-output or one gate and a short wire
# outside, which is what the fast-corner hold check sees.
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock $clk_name $data_inputs
set_input_delay -min $io_min -clock $clk_name $data_inputs
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min $io_min -clock $clk_name [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# Reset
# rst_ni is released synchronously by the integrator's reset controller, so it
# has the same budget as the data inputs and its recovery and removal checks
# are real once placement has buffered the reset tree. Before placement the
# net is one unbuffered driver of every flop, so the synthesis timing report
# sets a false path from rst_ni and times data pins only.
