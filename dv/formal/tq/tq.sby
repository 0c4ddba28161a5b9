# release, order and loss properties of the queue under timebase loads and the wrap, and the
# enables of its clock gates, with two entries a gate
# prove: 4 entries, 10-bit times, inserts close to the queued times; unbounded, by k-induction at depth 4
# far: 4 entries, 10-bit times, any insert times, no order properties; unbounded, by k-induction at depth 4
# prove6: 6 entries, 12-bit times, as prove; unbounded, by k-induction at depth 4
# bmc: 8 entries, 10-bit times, as prove; bounded, depth 14
[tasks]
prove
far
prove6
bmc

[options]
prove: mode prove
far: mode prove
prove6: mode prove
bmc: mode bmc
prove: depth 4
far: depth 4
prove6: depth 4
bmc: depth 14

[engines]
prove: smtbmc bitwuzla
far: smtbmc bitwuzla
prove6: smtbmc bitwuzla
bmc: abc bmc3

[script]
prove: read_slang -G DEPTH=4 -G STAMP_W=10 -G GATE_ENTRIES=2 --top tmg_tq_formal tmg_pkg.sv tmg_clk_gate_formal.sv tmg_tq.sv tmg_tq_formal.sv
far: read_slang -G DEPTH=4 -G STAMP_W=10 -G CLOSE=0 -G GATE_ENTRIES=2 --top tmg_tq_formal tmg_pkg.sv tmg_clk_gate_formal.sv tmg_tq.sv tmg_tq_formal.sv
prove6: read_slang -G DEPTH=6 -G STAMP_W=12 -G GATE_ENTRIES=2 --top tmg_tq_formal tmg_pkg.sv tmg_clk_gate_formal.sv tmg_tq.sv tmg_tq_formal.sv
bmc: read_slang -G DEPTH=8 -G STAMP_W=10 -G GATE_ENTRIES=2 --top tmg_tq_formal tmg_pkg.sv tmg_clk_gate_formal.sv tmg_tq.sv tmg_tq_formal.sv
prep -top tmg_tq_formal

[files]
../../../rtl/tmg_pkg.sv
../tmg_clk_gate_formal.sv
../../../rtl/tmg_tq.sv
tmg_tq_formal.sv
