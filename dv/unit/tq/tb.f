rtl/tmg_pkg.sv
rtl/tmg_clk_gate.sv
rtl/tmg_tq.sv
rtl/tmg_tq_chk.sv
dv/unit/tq/tb.sv
