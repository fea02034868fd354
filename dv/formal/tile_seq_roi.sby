[tasks]
coords_8

[options]
mode prove
depth 3
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_tile_seq_roi kb_pkg_roi.sv kb_gather_pkg.sv kb_ram_macro_pkg.sv kb_ram_1r1w.sv kb_fifo.sv kb_tile_seq_roi.sv fv_tile_seq_roi.sv
prep -top fv_tile_seq_roi
async2sync

[files]
$KB_GEN/kb_pkg_roi.sv
$KB_ROOT/rtl/kb_gather_pkg.sv
$KB_ROOT/rtl/lib/kb_ram_macro_pkg.sv
$KB_ROOT/rtl/lib/kb_ram_1r1w.sv
$KB_ROOT/rtl/lib/kb_fifo.sv
$KB_ROOT/rtl/kb_tile_seq_roi.sv
$KB_ROOT/dv/formal/fv_tile_seq_roi.sv
