-f rtl/lib/macros/macros.f
rtl/chk/kb_fifo_chk.sv
rtl/chk/kb_ram_sp_chk.sv
rtl/chk/kb_ram_1r1w_chk.sv
rtl/chk/kb_lib_binds.sv
