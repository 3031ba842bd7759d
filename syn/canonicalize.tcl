# Constant tables to logic
# The flow's memory size check counts a ROM like a RAM, so the SFU coefficient
# tables (256 x 73 bits per lane) are mapped to logic before it runs. RAMs are
# left for the check.
memory_collect
memory_map -rom-only
