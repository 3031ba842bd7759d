# Extra rules for the top-level testbench build, read by make after the Verilator makefile

# Written for Verilator 5.052. If another version names its objects otherwise, these rules lapse
# and the build is only slower.
verilator_version := 5.052

# The test sequence becomes one coroutine of some 300,000 lines, which gcc needs many minutes to
# optimize and which takes little of the run time. Compile it without optimization. The
# precompiled header was built for the other flags, so include the plain header instead.
Vkrl_tb___024root__0.o: OPT_FAST = -O0
Vkrl_tb___024root__0.o: VK_PCH_I_FAST = -include Vkrl_tb__pch.h

# That object also holds unoptimized copies of inline templates (queue accessors and the like),
# and the linker keeps the first copy it meets. Put the optimized objects ahead of the archive,
# since picking the unoptimized copies made the accuracy test half again as slow.
Vkrl_tb: LDFLAGS += $(filter-out Vkrl_tb___024root__0.o,$(VK_OBJS))
