rtl/tmg_pkg.sv
rtl/tmg_ram_sp.sv
rtl/tmg_clk_gate.sv
rtl/tmg_mem_answer.sv
rtl/tmg_tq.sv
rtl/tmg_frame_mul.sv
rtl/tmg_frame_window.sv
rtl/tmg_frame_tone.sv
rtl/tmg_frame_slot.sv
rtl/tmg_frame_phase.sv
rtl/tmg_frame_collision.sv
rtl/tmg_frame_out.sv
rtl/tmg_frame.sv
rtl/tmg_nco_table.sv
rtl/tmg_nco.sv
rtl/tmg_ro_tone.sv
rtl/tmg_ro.sv
rtl/tmg_gate_chk.sv
rtl/tmg_mem_answer_chk.sv
rtl/tmg_ro_chk.sv
dv/unit/ro/tb.sv
