rtl/tmg_pkg.sv
rtl/tmg_exec_regs.sv
rtl/tmg_exec.sv
rtl/tmg_exec_chk.sv
dv/unit/exec/exec_bench.sv
dv/unit/exec/tb.sv
