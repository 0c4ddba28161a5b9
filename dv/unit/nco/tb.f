rtl/tmg_pkg.sv
rtl/tmg_clk_gate.sv
rtl/tmg_nco_table.sv
rtl/tmg_nco.sv
rtl/tmg_nco_chk.sv
dv/unit/nco/tb.sv
