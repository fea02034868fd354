`verilator_config

// Checkers bound into a unit use its reset in disable iff, which Verilator reads as a
// synchronous use of a net that also clears flops asynchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// The synchronizer output is the asynchronous reset of the block, and checkers read it in
// disable iff, so the same warning names the synchronizer flops.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/kb_reset_sync.sv"
