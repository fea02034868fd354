[tasks]
shipped

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_tile_seq_feed kb_pkg.sv kb_ram_macro_pkg.sv kb_ram_1r1w.sv kb_fifo.sv kb_tile_seq_feed.sv fv_tile_seq_feed.sv
prep -top fv_tile_seq_feed
async2sync

[files]
$KB_ROOT/rtl/kb_pkg.sv
$KB_ROOT/rtl/lib/kb_ram_macro_pkg.sv
$KB_ROOT/rtl/lib/kb_ram_1r1w.sv
$KB_ROOT/rtl/lib/kb_fifo.sv
$KB_ROOT/rtl/kb_tile_seq_feed.sv
$KB_ROOT/dv/formal/fv_tile_seq_feed.sv
