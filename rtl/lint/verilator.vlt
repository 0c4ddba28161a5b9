`verilator_config

// one waiver a line, each with its reason on the line above

// the package holds the whole set of named widths, and each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*/tmg_pkg.sv"

// protection attributes carry no meaning for this slave, which serves every access alike
lint_off -rule UNUSEDSIGNAL -file "*/tmg_host.sv" -match "*s_axil_awprot*"
lint_off -rule UNUSEDSIGNAL -file "*/tmg_host.sv" -match "*s_axil_arprot*"

// a write burst ends on wlast, so its length is not needed
lint_off -rule UNUSEDSIGNAL -file "*/tmg_host_mem.sv" -match "*s_axi_awlen*"

// result and drop inputs are sized for the largest build, and a smaller build leaves the upper sources idle
lint_off -rule UNUSEDSIGNAL -file "*/tmg_sched.sv" -match "*fb_sched_result_i*"
lint_off -rule UNUSEDSIGNAL -file "*/tmg_sched.sv" -match "*fb_sched_drop_i*"

// each stage of the result time and each tone's result registers load on their own gated clock,
// and no bit is written under two clocks. the warning shows only with the checkers bound, which
// sample these registers on the free-running clock
lint_off -rule MULTIDRIVEN -file "*/tmg_ro.sv" -match "*end_time_q*"
lint_off -rule MULTIDRIVEN -file "*/tmg_ro.sv" -match "*result_*_q*"
