`verilator_config

// testbench waivers, one a line, each with its reason on the line above

// testbench state takes its first value where it is declared, since no testbench process is reset
lint_off -rule PROCASSINIT -file "*dv/*"

// testbench processes on a clock edge are models and monitors, not flops, and update their own
// state at once
lint_off -rule BLKSEQ -file "*dv/*"

// the testbench processes sample the reset that the design takes asynchronously
lint_off -rule SYNCASYNCNET -file "*dv/*" -match "*rst_n*"

// testbench variables are whole ints, bundles or records of which a helper or check reads the
// bits it needs, and a testbench checks only some fields of a port
lint_off -rule UNUSEDSIGNAL -file "*dv/*" -match "Bits of *"

// the package holds the whole encoding of thread states and opcodes, and each test uses some of it
lint_off -rule UNUSEDPARAM -file "*dv/tb/tmg_tb_pkg.sv"

// the package holds the testbench classes
lint_off -rule DECLFILENAME -file "*dv/tb/tmg_tb_pkg.sv"

// the frame model package keeps the name of its file with the package suffix
lint_off -rule DECLFILENAME -file "*dv/unit/frame/tb_frame_model.sv"
