export PLATFORM = asap7

# the block and its netlist are given on the command line
export DESIGN_NAME ?= kb_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))kb_top.sdc

# every macro that the RAM wrapper can choose
KB_MACROS = fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
  fakeram7_2048x39 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(KB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow corner for optimization, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Rows and their supply vias are kept clear of the macro pin edges, and rows narrower than
# 14 um beside a macro would get no taps.
export MACRO_PLACE_HALO = 7 7
export MACRO_ROWS_HALO_X = 7
export MACRO_ROWS_HALO_Y = 7

# units with macros need room for the halos
KB_MACRO_BLOCKS = kb_act_spad kb_wgt_spad kb_agen kb_gather kb_interp kb_accum
ifneq ($(filter $(DESIGN_NAME),$(KB_MACRO_BLOCKS)),)
export CORE_UTILIZATION = 20
endif

# timing repair
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 10

# The write data of the activation scratchpad fans out to its macros behind long hold-buffer
# chains, and with a margin of 20 the routed WC corner ended 13 ps short at a macro data pin.
ifeq ($(DESIGN_NAME),kb_act_spad)
export SETUP_SLACK_MARGIN = 60
endif

# The 64 macros of the activation scratchpad spread over a 512 um die at 20, where the clock
# reached the read-select register about 890 ps late and the read data, then decoded in the
# output cycle, missed its output budget by 702 ps. A denser floorplan shortens the clock tree
# (see syn/README.rst).
ifeq ($(DESIGN_NAME),kb_act_spad)
export CORE_UTILIZATION = 33
endif

export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))post_cts.tcl
