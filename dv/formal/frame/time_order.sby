# the time order of tmg_pkg equals bit 47 of the 48-bit difference, for all pairs of times
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top time_order_formal tmg_pkg.sv time_order_formal.sv
prep -top time_order_formal

[files]
../../../rtl/tmg_pkg.sv
time_order_formal.sv
