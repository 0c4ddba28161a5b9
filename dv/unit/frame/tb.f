rtl/tmg_pkg.sv
rtl/tmg_clk_gate.sv
rtl/tmg_frame_mul.sv
rtl/tmg_frame_slot.sv
rtl/tmg_frame_window.sv
rtl/tmg_frame_phase.sv
rtl/tmg_frame_collision.sv
rtl/tmg_frame_out.sv
rtl/tmg_frame_tone.sv
rtl/tmg_frame.sv
rtl/tmg_gate_chk.sv
rtl/tmg_frame_chk.sv
rtl/tmg_frame_out_chk.sv
rtl/tmg_frame_phase_chk.sv
rtl/tmg_frame_slot_chk.sv
rtl/tmg_frame_tone_chk.sv
rtl/tmg_frame_window_chk.sv
dv/unit/frame/tb_frame_model.sv
dv/unit/frame/tb.sv
