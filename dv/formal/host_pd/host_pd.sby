# shadow sets, refusals, commit acceptance and pulses, clip bits and read-back of the
# predistorter registers against the register map, behind a model of the host's write channel
# with a master that holds each write until it is taken, and a reset in any cycle.
# prove3 (3 lanes) is the smallest that has every case, prove2 and prove8 are the two builds.
# all three unbounded, by k-induction at depth 4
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
prove3: read_slang -G N_OUT=3 --top host_pd_formal tmg_pkg.sv tmg_host_pd.sv host_pd_formal.sv
prove2: read_slang -G N_OUT=2 --top host_pd_formal tmg_pkg.sv tmg_host_pd.sv host_pd_formal.sv
prove8: read_slang -G N_OUT=8 --top host_pd_formal tmg_pkg.sv tmg_host_pd.sv host_pd_formal.sv
prep -top host_pd_formal

[files]
../../../rtl/tmg_pkg.sv
../../../rtl/tmg_host_pd.sv
host_pd_formal.sv
