# bounded proof of the release rules at depth 4, 10 cycles from reset
[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang tmg_pkg.sv tmg_tq.sv tmg_tq_formal.sv --top tmg_tq_formal
prep -top tmg_tq_formal

[files]
../../../rtl/tmg_pkg.sv
../../../rtl/tmg_tq.sv
tmg_tq_formal.sv
