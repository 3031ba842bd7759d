# Extra rules for the sampler's top-level testbench build, read by make after the Verilator
# makefile

# Written for Verilator 5.052. If another version names its objects otherwise, these rules lapse
# and the build is only slower.
verilator_version := 5.052

# The test sequence becomes one coroutine of some 250,000 lines, which gcc needs many minutes to
# optimize and which takes little of the run time. Compile it without optimization. The
# precompiled header was built for the other flags, so include the plain header instead.
Vkrl_smp_tb___024root__0.o: OPT_FAST = -O0
Vkrl_smp_tb___024root__0.o: VK_PCH_I_FAST = -include Vkrl_smp_tb__pch.h

# Keep the optimized copies of inline templates ahead of the unoptimized object at link time.
Vkrl_smp_tb: LDFLAGS += $(filter-out Vkrl_smp_tb___024root__0.o,$(VK_OBJS))
