# closed-form frame phase against a running accumulator at 8-bit frequency, phase and time, and
# the multiplier's clock gate: no write with the enable low, nothing changes while it is low
# prove: unbounded by k-induction at depth 4; bmc: bounded, depth 12
[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DTMG_FORMAL --top frame_formal tmg_clk_gate_formal.sv tmg_frame_mul.sv frame_formal.sv
prep -top frame_formal

[files]
../tmg_clk_gate_formal.sv
../../../rtl/tmg_frame_mul.sv
frame_formal.sv
