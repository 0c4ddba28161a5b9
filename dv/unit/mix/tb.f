rtl/tmg_pkg.sv
rtl/tmg_mix.sv
dv/unit/mix/tb.sv
