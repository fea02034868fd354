[tasks]
flops_3
flops_4
ram_4

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
flops_3: read_slang -G Depth=3 -G Width=1 --top fv_fifo kb_ram_macro_pkg.sv kb_ram_1r1w.sv kb_fifo.sv fv_fifo.sv
flops_4: read_slang -G Depth=4 -G Width=1 --top fv_fifo kb_ram_macro_pkg.sv kb_ram_1r1w.sv kb_fifo.sv fv_fifo.sv
ram_4: read_slang -G Depth=4 -G Width=1 --top fv_fifo kb_ram_macro_pkg.sv fv_ram_1r1w_ideal.sv kb_fifo.sv fv_fifo.sv
prep -top fv_fifo
async2sync

[files]
flops_3: $KB_ROOT/rtl/lib/kb_ram_macro_pkg.sv
flops_4: $KB_ROOT/rtl/lib/kb_ram_macro_pkg.sv
ram_4: $KB_GEN/kb_ram_macro_pkg.sv
$KB_ROOT/rtl/lib/kb_ram_1r1w.sv
$KB_ROOT/rtl/lib/kb_fifo.sv
$KB_ROOT/dv/formal/fv_ram_1r1w_ideal.sv
$KB_ROOT/dv/formal/fv_fifo.sv
