rtl/tmg_env_chk.sv
rtl/tmg_exec_chk.sv
rtl/tmg_fb_chk.sv
rtl/tmg_fetch_chk.sv
rtl/tmg_frame_chk.sv
rtl/tmg_frame_out_chk.sv
rtl/tmg_frame_phase_chk.sv
rtl/tmg_frame_slot_chk.sv
rtl/tmg_frame_tone_chk.sv
rtl/tmg_frame_window_chk.sv
rtl/tmg_gate_chk.sv
rtl/tmg_mem_answer_chk.sv
rtl/tmg_host_chk.sv
rtl/tmg_host_mem_chk.sv
rtl/tmg_host_pd_chk.sv
rtl/tmg_lane_chk.sv
rtl/tmg_nco_chk.sv
rtl/tmg_pd_chk.sv
rtl/tmg_ro_chk.sv
rtl/tmg_sched_chk.sv
rtl/tmg_tq_chk.sv
rtl/tmg_xt_chk.sv
rtl/tmg_top_chk.sv
