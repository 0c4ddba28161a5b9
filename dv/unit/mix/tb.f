rtl/tmg_pkg.sv
rtl/tmg_clk_gate.sv
rtl/tmg_mix.sv
dv/unit/mix/tb.sv
