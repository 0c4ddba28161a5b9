rtl/tmg_pkg.sv
rtl/tmg_sched_credit.sv
rtl/tmg_sched_acq.sv
rtl/tmg_sched.sv
rtl/tmg_sched_chk.sv
dv/unit/sched/tb.sv
