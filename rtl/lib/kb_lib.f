rtl/lib/kb_ram_macro_pkg.sv
rtl/lib/kb_ram_sp_macro.sv
rtl/lib/kb_ram_1r1w_macro.sv
rtl/lib/kb_ram_sp.sv
rtl/lib/kb_ram_1r1w.sv
rtl/lib/kb_fifo.sv
rtl/lib/kb_reset_sync.sv
rtl/lib/kb_ecc_enc.sv
rtl/lib/kb_ecc_dec.sv
rtl/lib/kb_ecc_write.sv
