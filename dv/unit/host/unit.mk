HOST_TB_SOURCES := rtl/kb_pkg.sv rtl/kb_host_client.sv rtl/kb_host_if.sv \
  rtl/chk/kb_host_client_chk.sv rtl/chk/kb_host_client_bind.sv rtl/chk/kb_host_if_chk.sv \
  rtl/chk/kb_host_if_bind.sv dv/unit/host/tb_kb_host_if.sv

$(eval $(call kb_verilator_test,test-host,tb_kb_host_if,,dv/unit/host/kb_host_tb.vlt $(HOST_TB_SOURCES),,))
