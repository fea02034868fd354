[tasks]
slots_4

[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc yices

[script]
read_slang --top fv_gather_miss kb_pkg.sv kb_gather_pkg.sv kb_ram_macro_pkg.sv fv_ram_1r1w_ideal.sv kb_fifo.sv kb_gather_miss.sv fv_gather_miss.sv
prep -top fv_gather_miss
async2sync

[files]
kb_pkg.sv $KB_GEN/kb_pkg_gather.sv
kb_gather_pkg.sv $KB_GEN/kb_gather_pkg.sv
$KB_ROOT/rtl/lib/kb_ram_macro_pkg.sv
$KB_ROOT/dv/formal/fv_ram_1r1w_ideal.sv
$KB_ROOT/rtl/lib/kb_fifo.sv
$KB_ROOT/rtl/kb_gather_miss.sv
$KB_ROOT/dv/formal/fv_gather_miss.sv
