`verilator_config

// The unit testbench builds one unit, which uses a part of each package.
lint_off -rule UNUSEDPARAM -file "*rtl/kb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kb_gather_pkg.sv"

// The reference model takes whole instructions, of which it reads a part.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/seq/tb_*"
