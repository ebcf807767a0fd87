dv/unit/host/ut_regs_pkg.sv
dv/unit/host/ut_regs_dpi.cpp
