[tasks]
flops_5
flops_8

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
flops_5: read_slang -G Depth=5 -G Width=1 --top fv_ram kb_ram_macro_pkg.sv kb_ram_1r1w.sv kb_ram_sp.sv fv_ram.sv
flops_8: read_slang -G Depth=8 -G Width=2 --top fv_ram kb_ram_macro_pkg.sv kb_ram_1r1w.sv kb_ram_sp.sv fv_ram.sv
prep -top fv_ram

[files]
$KB_ROOT/rtl/lib/kb_ram_macro_pkg.sv
$KB_ROOT/rtl/lib/kb_ram_1r1w.sv
$KB_ROOT/rtl/lib/kb_ram_sp.sv
$KB_ROOT/dv/formal/fv_ram.sv
