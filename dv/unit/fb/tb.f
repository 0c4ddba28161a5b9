rtl/tmg_pkg.sv
rtl/tmg_sync2.sv
rtl/tmg_fb.sv
rtl/tmg_fb_chk.sv
dv/unit/fb/tb.sv
