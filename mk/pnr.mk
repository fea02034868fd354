# Layout is a release step and stays out of CI. The block is taken unit by unit: each
# instance of kb_top is laid out whole from syn/config.mk and syn/kb_top.sdc.
PNR_BLOCKS := kb_host_if kb_cmd_proc kb_dma kb_act_spad kb_wgt_spad kb_tile_seq kb_agen \
  kb_gather kb_interp kb_mac_array kb_accum kb_vpu
PNR_TARGETS := $(addprefix pnr-,$(PNR_BLOCKS))

# every unit is built from the design list with its own top
KB_DESIGN_FILES := rtl/kb_top.f

.PHONY: pnr $(PNR_TARGETS)

pnr:
	-@$(MAKE) --no-print-directory -k $(PNR_TARGETS)
	@python3 syn/pnr_report.py summary --dir $(BUILD)/pnr --out $(BUILD)/pnr/summary.rpt \
	  $(PNR_BLOCKS)

$(PNR_TARGETS): pnr-%:
	@$(PNR_RUN) $* $(BUILD)/pnr/$* rtl/lib/macros/macros.f $(KB_DESIGN_FILES)
