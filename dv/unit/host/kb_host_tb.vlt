`verilator_config

// The testbench reads the ECC registers and fault outputs, not the ring configuration.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/host/tb_*"
