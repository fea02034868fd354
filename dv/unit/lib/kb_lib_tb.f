rtl/kb_pkg.sv
dv/unit/lib/kb_lib_ram_sp_test.sv
dv/unit/lib/kb_lib_ram_1r1w_test.sv
dv/unit/lib/kb_lib_fifo_test.sv
dv/unit/lib/kb_lib_ecc_test.sv
dv/unit/lib/kb_lib_tb_core.sv
