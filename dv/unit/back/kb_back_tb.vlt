`verilator_config

// A unit testbench builds one unit, which uses a small part of the shared package.
lint_off -rule UNUSEDPARAM -file "*rtl/kb_pkg.sv"

// Testbench helpers take whole instructions of which they read a part.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/back/tb_*"
