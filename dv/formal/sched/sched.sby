# share and pending-count proofs with one lane of each kind and an 8-cycle window
# prove2 and prove3 (2 and 3 threads): unbounded, by k-induction at depth 24 (three windows)
# bmc (2 threads): bounded, depth 24
[tasks]
prove2 prove
prove3 prove
bmc

[options]
prove: mode prove
bmc: mode bmc
depth 24

[engines]
smtbmc yices

[script]
prove2: read_slang -DTMG_FORMAL -G N_THR=2 --top sched_formal tmg_pkg.sv tmg_sched_credit.sv tmg_sched_acq.sv tmg_sched.sv tmg_sched_chk.sv sched_formal.sv
prove3: read_slang -DTMG_FORMAL -G N_THR=3 --top sched_formal tmg_pkg.sv tmg_sched_credit.sv tmg_sched_acq.sv tmg_sched.sv tmg_sched_chk.sv sched_formal.sv
bmc: read_slang -DTMG_FORMAL -G N_THR=2 --top sched_formal tmg_pkg.sv tmg_sched_credit.sv tmg_sched_acq.sv tmg_sched.sv tmg_sched_chk.sv sched_formal.sv
prep -top sched_formal

[files]
../../../rtl/tmg_pkg.sv
../../../rtl/tmg_sched_credit.sv
../../../rtl/tmg_sched_acq.sv
../../../rtl/tmg_sched.sv
../../../rtl/tmg_sched_chk.sv
sched_formal.sv
