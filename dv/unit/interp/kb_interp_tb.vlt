`verilator_config

// Model helpers take whole samples and tags of which they read a few fields.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/interp/tb_*"
