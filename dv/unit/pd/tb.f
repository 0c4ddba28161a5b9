rtl/tmg_pkg.sv
rtl/tmg_clk_gate.sv
rtl/tmg_pd_sample.sv
rtl/tmg_pd.sv
rtl/tmg_xt.sv
rtl/tmg_pd_chk.sv
rtl/tmg_xt_chk.sv
dv/unit/pd/tb.sv
