rtl/tmg_clk_gate.sv
rtl/tmg_frame_mul.sv
dv/formal/frame/frame_formal.sv
dv/formal/frame/frame_formal_tb.sv
