[tasks]
shipped

[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top fv_cmd_decode kb_pkg.sv kb_cmd_pkg.sv kb_cmd_arith.sv kb_cmd_check.sv kb_cmd_decode_level.sv kb_cmd_decode.sv fv_cmd_decode_props.sv fv_cmd_decode.sv
prep -top fv_cmd_decode
async2sync

[files]
$KB_ROOT/rtl/kb_pkg.sv
$KB_ROOT/rtl/kb_cmd_pkg.sv
$KB_ROOT/rtl/kb_cmd_arith.sv
$KB_ROOT/rtl/kb_cmd_check.sv
$KB_ROOT/rtl/kb_cmd_decode_level.sv
$KB_ROOT/rtl/kb_cmd_decode.sv
$KB_ROOT/dv/formal/fv_cmd_decode_props.sv
$KB_ROOT/dv/formal/fv_cmd_decode.sv
