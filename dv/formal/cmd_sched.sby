[tasks]
shipped
o_race

[options]
shipped: mode prove
shipped: depth 3
o_race: mode bmc
o_race: depth 8
timeout 900

[engines]
shipped: smtbmc yices
o_race: smtbmc yices

[script]
shipped: read_slang --top fv_cmd_sched kb_pkg.sv kb_cmd_pkg.sv kb_ram_macro_pkg.sv kb_ram_1r1w.sv kb_fifo.sv kb_cmd_sched.sv fv_cmd_sched.sv
o_race: read_slang -D FV_O_RACE --top fv_cmd_sched kb_pkg.sv kb_cmd_pkg.sv kb_ram_macro_pkg.sv kb_ram_1r1w.sv kb_fifo.sv kb_cmd_sched.sv fv_cmd_sched.sv
prep -top fv_cmd_sched
async2sync

[files]
$KB_ROOT/rtl/kb_pkg.sv
$KB_ROOT/rtl/kb_cmd_pkg.sv
$KB_ROOT/rtl/lib/kb_ram_macro_pkg.sv
$KB_ROOT/rtl/lib/kb_ram_1r1w.sv
$KB_ROOT/rtl/lib/kb_fifo.sv
$KB_ROOT/rtl/kb_cmd_sched.sv
$KB_ROOT/dv/formal/fv_cmd_sched.sv
