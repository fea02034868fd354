[tasks]
shipped

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_ecc kb_pkg.sv kb_ecc_enc.sv kb_ecc_dec.sv fv_ecc.sv
prep -top fv_ecc

[files]
$KB_ROOT/rtl/kb_pkg.sv
$KB_ROOT/rtl/lib/kb_ecc_enc.sv
$KB_ROOT/rtl/lib/kb_ecc_dec.sv
$KB_ROOT/dv/formal/fv_ecc.sv
