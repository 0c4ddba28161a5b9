`verilator_config

// one waiver a line, each with its reason on the line above
