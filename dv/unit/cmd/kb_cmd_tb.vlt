`verilator_config

// The unit testbench builds the walker and the scheduler, which use a part of each package.
lint_off -rule UNUSEDPARAM -file "*rtl/kb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kb_cmd_pkg.sv"

// The testbench drives whole instructions and reads a part of the scheduler's status.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/cmd/tb_*"
