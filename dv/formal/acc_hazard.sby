[tasks]
shipped

[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top fv_acc_hazard kb_pkg.sv kb_acc_hazard.sv fv_acc_hazard.sv
prep -top fv_acc_hazard
async2sync

[files]
$KB_ROOT/rtl/kb_pkg.sv
$KB_ROOT/rtl/kb_acc_hazard.sv
$KB_ROOT/dv/formal/fv_acc_hazard.sv
