# Hold repair allowance
# A unit's input ports see the block's 125 ps minimum input delay against an
# ideal clock, while its register-file macros see the whole clock tree and a
# 50 ps hold time. Every write data and address bit that comes straight from a
# port then needs about 100 ps of delay, more buffers than the flow's default
# of 20% of the instances. Inside the block those pins face another unit's
# flops on the same tree.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
