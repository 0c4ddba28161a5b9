# bounded proof of the release rules for a queue of depth 4, 7 cycles from reset;
# deeper runs did not finish within the time-out
[options]
mode bmc
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang tmg_pkg.sv tmg_tq.sv tmg_tq_formal.sv --top tmg_tq_formal
prep -top tmg_tq_formal

[files]
../../../rtl/tmg_pkg.sv
../../../rtl/tmg_tq.sv
tmg_tq_formal.sv
