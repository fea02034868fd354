[tasks]
shipped

[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc yices

[script]
read_slang --top fv_cmd_sched kb_pkg.sv kb_cmd_pkg.sv kb_ram_macro_pkg.sv kb_ram_1r1w.sv kb_fifo.sv kb_cmd_board.sv kb_cmd_drain.sv kb_cmd_sched.sv fv_cmd_sched.sv
prep -top fv_cmd_sched
async2sync

[files]
$KB_ROOT/rtl/kb_pkg.sv
$KB_ROOT/rtl/kb_cmd_pkg.sv
$KB_ROOT/rtl/lib/kb_ram_macro_pkg.sv
$KB_ROOT/rtl/lib/kb_ram_1r1w.sv
$KB_ROOT/rtl/lib/kb_fifo.sv
$KB_ROOT/rtl/kb_cmd_board.sv
$KB_ROOT/rtl/kb_cmd_drain.sv
$KB_ROOT/rtl/kb_cmd_sched.sv
$KB_ROOT/dv/formal/fv_cmd_sched.sv
