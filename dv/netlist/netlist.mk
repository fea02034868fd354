# Gate-level runs of the synthesized kb_top are release steps and stay out of CI. They take the
# netlist of make synth and synthesize when it is missing or older than the RTL. Synthesis is
# run without the area and slack checks of make synth, which do not bear on function.
NETLIST := $(BUILD)/synth/netlist.v
NETLIST_RTL := $(shell mk/expand_list.sh rtl/kb_top.f 2> /dev/null)
NETLIST_MACROS := rtl/lib/macros/macros.f

# the shortest deformable and attention tests of the CI set, the latter with points on two
# levels, the ROI test with samples on every border case, a short codebook test with
# convolution, matrix-multiply, depthwise and deformable layers of both index widths,
# single-bit and double-bit injections into the activation scratchpad, and a layer of client 0
# cut by client 1 and resumed
NETLIST_TESTS := conv_smoke,deform_corner_cases,attn_edge_points,roi_borders,cb_padding
NETLIST_TESTS := $(NETLIST_TESTS),ecc_inject_act,preempt_conv_int8

.PHONY: netlist-sim netlist-xstart

$(NETLIST): $(NETLIST_RTL) syn/kb_top.sdc
	@$(SYNTH_RUN) kb_top $(SYNTH_SDC) $(BUILD)/synth rtl/kb_top.f $(NETLIST_MACROS)

netlist-xstart: $(NETLIST)
	@mkdir -p $(BUILD)/logs
	@rm -f $(BUILD)/logs/netlist-xstart.log
	@echo "simulator netlist-xstart"
	@NPROC=$(NPROC) SEED=$(SEED) $(NETLIST_RUN) sv $(BUILD)/netlist-xstart tb_kb_xstart $(NETLIST) -f $(NETLIST_MACROS) \
	  dv/netlist/tb_kb_xstart.sv 2>&1 | tee $(BUILD)/logs/netlist-xstart.log
	@$(call kb_check_log,netlist-xstart)

netlist-sim: $(NETLIST)
	@mkdir -p $(BUILD)/logs $(BUILD)/netlist-sim/cases
	@rm -f $(BUILD)/logs/netlist-sim.log
	@echo "simulator netlist-sim"
	@NPROC=$(NPROC) SEED=$(SEED) $(NETLIST_RUN) harness $(BUILD)/netlist-sim kb_top $(NETLIST) -f $(NETLIST_MACROS) \
	  $(filter-out %.sv,$(TOP_TB_SOURCES)) $(TOP_TB_OPTIONS) -- +test=$(NETLIST_TESTS) \
	  +case_dir=$(BUILD)/netlist-sim/cases 2>&1 | tee $(BUILD)/logs/netlist-sim.log
	@$(call kb_check_log,netlist-sim)
