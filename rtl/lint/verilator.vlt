`verilator_config

// Checkers bound into a unit use its reset in disable iff, which Verilator reads as a
// synchronous use of a net that also clears flops asynchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// The synchronizer output is the asynchronous reset of the block, and checkers read it in
// disable iff, so the same warning names the synchronizer flops.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/kb_reset_sync.sv"

// The package carries the constants of the offset buffer and the descriptor image for the
// deformable units and the testbench, which a partial build does not reference.
lint_off -rule UNUSEDPARAM -file "*rtl/kb_pkg.sv"

// The gather package carries the constants of the miss engine for its own testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/kb_gather_pkg.sv"

// A level entry of the COMPUTE queue is read back through a function of the whole entry, of
// which only the level's fields are used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kb_pkg.sv" -match "*'entry'*"

// The step walker does not read the attention fields of a COMPUTE.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kb_tile_seq_walk.sv" -match "*'cmd_walk_i'*"
