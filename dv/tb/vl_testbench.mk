# Extra rules for the Verilator builds of the top-level harnesses
# The model and Verilator's own library are built at -O1, which compiles in about half the time
# of the default -Os and runs no slower.
OPT_FAST := -O1
OPT_GLOBAL := -O1

# Every test task of a harness is inlined into one initial coroutine, which the C++ compiler takes
# many minutes to optimise, so the harness module's own files are built without optimisation. The
# precompiled header was built with optimisation and would be refused, so those files read the
# plain header instead.
$(VM_PREFIX)_tb_%.o: OPT_FAST := -O0
$(VM_PREFIX)_tb_%.o: OPT_SLOW := -O0
$(VM_PREFIX)_tb_%.o: VK_PCH_I_FAST := $(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h
$(VM_PREFIX)_tb_%.o: VK_PCH_I_SLOW := $(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h
