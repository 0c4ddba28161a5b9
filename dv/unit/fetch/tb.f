rtl/tmg_pkg.sv
rtl/tmg_ram_sp.sv
rtl/tmg_clk_gate.sv
rtl/tmg_mem_answer.sv
rtl/tmg_fetch.sv
rtl/tmg_gate_chk.sv
rtl/tmg_mem_answer_chk.sv
rtl/tmg_fetch_chk.sv
dv/unit/fetch/tb_share.sv
dv/unit/fetch/tb.sv
