`verilator_config

// The unit testbenches build one unit, which uses a part of each package.
lint_off -rule UNUSEDPARAM -file "*rtl/kb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kb_gather_pkg.sv"

// The testbench drives only the sample fields the miss path reads and reads back its id.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/gather/tb_*"

// The environment process keeps its scoreboard in variables that it reads back in the same step.
lint_off -rule BLKSEQ -file "*dv/unit/gather/tb_*"
