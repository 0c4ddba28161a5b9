rtl/tmg_pkg.sv
rtl/tmg_clk_gate.sv
rtl/tmg_mem_answer.sv
rtl/tmg_ram_sp.sv
rtl/tmg_env_recip.sv
rtl/tmg_env_slot.sv
rtl/tmg_env_interp.sv
rtl/tmg_env.sv
rtl/tmg_gate_chk.sv
rtl/tmg_mem_answer_chk.sv
rtl/tmg_env_chk.sv
dv/unit/env/tb.sv
