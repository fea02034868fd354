[tasks]
ring_3

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top fv_cmd_client kb_pkg_client.sv kb_cmd_pkg_client.sv kb_cmd_client.sv fv_cmd_client.sv
prep -top fv_cmd_client
async2sync

[files]
$KB_GEN/kb_pkg_client.sv
$KB_GEN/kb_cmd_pkg_client.sv
$KB_ROOT/rtl/kb_cmd_client.sv
$KB_ROOT/dv/formal/fv_cmd_client.sv
