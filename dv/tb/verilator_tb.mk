# Extra make rules for the Verilator build of the top-level testbench. The run script compiles the
# design's objects at its optimization level and the start-up code (Verilator's slow objects)
# without optimization, because it runs once.
# The initial block of tb_top holds every top-level test as one coroutine, which the C++ compiler
# takes many minutes to optimize, so the testbench's own objects are compiled without
# optimization. They cannot use the precompiled header, which is built with the design's
# optimization level, so they include its source instead.
Vtb_top_tb_top__%.o: override OPT_FAST := -O0
Vtb_top_tb_top__%.o: override VK_PCH_I_FAST := -include Vtb_top__pch.h
