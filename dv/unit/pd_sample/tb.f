rtl/tmg_pkg.sv
rtl/tmg_pd_sample.sv
dv/unit/pd_sample/tb.sv
