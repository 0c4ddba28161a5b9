# crossbar words, pre-cursor samples and both nonzero flags against each lane's word of the
# previous cycle, each straight from the named lane's register, and each lane's register held
# while the lane is silent, with any selects and a reset in any cycle. prove3 (3 lanes) is the
# smallest that has every case, prove2 and prove8 are the two builds. all three unbounded, by
# k-induction at depth 4
[tasks]
prove3
prove2
prove8

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
prove3: read_slang -G N_OUT=3 --top xt_formal tmg_pkg.sv tmg_xt.sv xt_formal.sv
prove2: read_slang -G N_OUT=2 --top xt_formal tmg_pkg.sv tmg_xt.sv xt_formal.sv
prove8: read_slang -G N_OUT=8 --top xt_formal tmg_pkg.sv tmg_xt.sv xt_formal.sv
prep -top xt_formal

[files]
../../../rtl/tmg_pkg.sv
../../../rtl/tmg_xt.sv
xt_formal.sv
