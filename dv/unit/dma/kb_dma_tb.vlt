`verilator_config

// The testbench does its arithmetic in 32 and 64 bits on purpose, away from the design's widths.
lint_off -rule WIDTHEXPAND -file "*dv/unit/dma/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/dma/*"

// The bus model and the monitors keep their bookkeeping in blocking variables, shared between
// the clocked processes that update it, and helpers take whole structs of which they read a part.
lint_off -rule BLKSEQ -file "*dv/unit/dma/*"
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/dma/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/dma/*"

// The memory model class shares the file of the reference package.
lint_off -rule DECLFILENAME -file "*dv/unit/dma/kb_dma_ref_pkg.sv"
