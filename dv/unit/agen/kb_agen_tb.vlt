`verilator_config

// The unit testbenches build one unit, which uses a part of each package.
lint_off -rule UNUSEDPARAM -file "*rtl/kb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kb_gather_pkg.sv"

// The checker process keeps its counts in variables that it reads back in the same step.
lint_off -rule BLKSEQ -file "*dv/unit/agen/tb_*"

// The reference takes whole steps and integers of which it reads a part.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/agen/tb_*"
