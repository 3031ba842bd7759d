# Constant tables to logic
# The flow's memory size check counts a ROM like a RAM, so the SFU coefficient
# tables (64 or 128 pieces per lane) are mapped to logic before it runs. RAMs
# are left for the check.
memory_collect
memory_map -rom-only

# Identical modules
# The frontend gives every instance a module of its own. Instances with the
# same body share one module again, so that each is mapped once.
set merge_input $::env(RESULTS_DIR)/1_1_elaborated.rtlil
set merge_output $::env(RESULTS_DIR)/1_1_merged.rtlil
write_rtlil $merge_input
puts [exec python3 [file dirname [info script]]/merge_modules.py $merge_input $merge_output]
design -reset
read_rtlil $merge_output
hierarchy -check -top $::env(DESIGN_NAME)

# Sums of products as one module
# The terms of a sum share operands, and the flow's coarse optimization shares
# logic only inside a module, so every krl_fp_sop takes its term and sum
# modules back in before mapping. Layout still takes them as leaves.
flatten {krl_fp_sop$*}
hierarchy -check -top $::env(DESIGN_NAME)
