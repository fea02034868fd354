TOP_TB_LISTS := rtl/kb_top.f rtl/kb_sim.f
TOP_TB_SOURCES := dv/tb/kb_interp_mon.sv \
  $(sort $(wildcard dv/harness/*.cpp dv/model/*.cpp dv/tests/*.cpp)) dv/tb/tb_main.cpp
TOP_TB_INCLUDES := -CFLAGS -I$(CURDIR)/dv/harness -CFLAGS -I$(CURDIR)/dv/model \
  -CFLAGS -I$(CURDIR)/dv/tests
TOP_TB_OPTIONS := $(TOP_TB_INCLUDES) -MAKEFLAGS OPT_FAST=-O2

# Verilator's model runs as fast at -O1 as at -O2 and compiles several times faster. Its
# include folders are given relative to the object folder, so that the generated makefile of a
# copy of the tree (a mutant run) is the same and the runtime objects are not compiled again.
TOP_MODEL_ROOT := $(shell realpath -m --relative-to=$(BUILD)/top-model/obj .)
TOP_MODEL_OPTIONS := -CFLAGS -I$(TOP_MODEL_ROOT)/dv/harness -CFLAGS -I$(TOP_MODEL_ROOT)/dv/model \
  -CFLAGS -I$(TOP_MODEL_ROOT)/dv/tests -MAKEFLAGS OPT_FAST=-O1
TOP_TB_ARGUMENTS = +case_dir=$(BUILD)/$(1)/cases +cover_out=$(BUILD)/$(1)/cover_points$(2).txt

# one Verilator model for test-top, test-sampler and the mutant runs
$(eval $(call kb_verilator_model,top-model,kb_top,$(TOP_TB_LISTS),$(TOP_TB_SOURCES),$(TOP_MODEL_OPTIONS)))

# Group ci runs one test per shard on Verilator, in test-top and, for group sampler, in test-sampler.
# The second simulator runs in CI only the tests named in dv/tests/alt_tests.txt, and
# test-top-alt-full runs group ci on it.
TOP_SHARDS ?= each
TOP_ALT_LIST := dv/tests/alt_tests.txt
kb_comma := ,
kb_space := $(subst ,, )
TOP_ALT_TESTS := $(subst $(kb_space),$(kb_comma),$(strip $(shell awk '!/^[[:space:]]*(\#|$$)/ {print $$1}' \
  $(TOP_ALT_LIST) 2> /dev/null)))
$(eval $(call kb_verilator_model_test,test-top,top-model,+test=@ci +skip=@sampler $(call TOP_TB_ARGUMENTS,test-top,.{shard}),$(TOP_SHARDS)))
$(eval $(call kb_sim_harness_test,test-top-alt,kb_top,$(TOP_TB_LISTS),$(TOP_TB_SOURCES),$(TOP_TB_OPTIONS) --x-assign unique --x-initial unique,+test=$(or $(TOP_ALT_TESTS),no_test_in_$(TOP_ALT_LIST)) $(call TOP_TB_ARGUMENTS,test-top-alt,.{shard}),$(TOP_SHARDS)))

# An empty or missing list selects a test that does not exist, which fails the run. A prerequisite
# that checked the list would let make start test-top-alt after every other test.
.PHONY: test-top-alt-full
test-top-alt-full:
	@$(MAKE) --no-print-directory test-top-alt TOP_ALT_TESTS=@ci

# $(call kb_check_accuracy,DIR,STATUS): the blended samples and the attention and ROI layers that
# a run wrote, against double precision. A failed attention or ROI check turns the run's status
# into a failure.
define kb_check_accuracy
astatus=0; python3 dv/scripts/check_attention.py $(1)/attention > $(1)/attention.log 2>&1 || astatus=$$?; \
  python3 dv/scripts/check_roi.py --tests $(1)/tests.log $(1)/attention >> $(1)/attention.log 2>&1 || astatus=$$?; \
  cat $(1)/attention.log; python3 dv/scripts/check_sampler.py --tests $(1)/tests.log \
  --status $$(( $(2) != 0 || astatus != 0 ))
endef

# the long set, with the blended samples of the whole run and of each perf seed checked on their
# own, and the attention layers of the perf tests with the block's reduced values
LONG_DIR := $(BUILD)/test-top-long
.PHONY: test-top-long
test-top-long:
	@mkdir -p $(BUILD)/logs $(LONG_DIR)
	@rm -rf $(BUILD)/logs/test-top-long.log $(LONG_DIR)/samples*.npy $(LONG_DIR)/attention
	@echo "verilator test-top-long"
	@$(call kb_verilate,test-top-long,kb_top,--cc --exe $(VERILATOR_SIM_FLAGS) --top-module kb_top \
	  $(addprefix -f ,$(TOP_TB_LISTS)) $(TOP_TB_SOURCES) $(TOP_MODEL_OPTIONS))
	@status=0; $(LONG_DIR)/obj/sim $(VERILATOR_RUN_FLAGS) +test=@long +sampler_out=$(LONG_DIR)/samples.npy \
	  +attention_out=$(LONG_DIR)/attention $(call TOP_TB_ARGUMENTS,test-top-long) > $(LONG_DIR)/tests.log 2>&1 \
	  || status=$$?; \
	  { cat $(LONG_DIR)/tests.log; $(call kb_check_accuracy,$(LONG_DIR),$$status) $(LONG_DIR)/samples*.npy; } 2>&1 \
	  | tee $(BUILD)/logs/test-top-long.log
	@python3 mk/summary.py --check $(BUILD)/logs/test-top-long.log

# reference model against onnxruntime and double-precision sampling
TOP_VECTORS := $(BUILD)/test-refmodel
TEST_TARGETS += test-refmodel
.PHONY: test-refmodel
test-refmodel:
	@mkdir -p $(BUILD)/logs $(TOP_VECTORS)/vectors
	@rm -f $(BUILD)/logs/test-refmodel.log
	@echo "c++ test-refmodel"
	@$(CXX) -std=c++17 -O2 -Wall -Idv/harness -Idv/model -Idv/tests -o $(TOP_VECTORS)/vectors_main \
	  dv/tb/vectors_main.cpp dv/tb/model_checks.cpp $(wildcard dv/model/*.cpp) dv/harness/memory.cpp dv/tests/stimulus.cpp
	@{ $(TOP_VECTORS)/vectors_main $(TOP_VECTORS)/vectors $(SEED) && \
	  python3 dv/scripts/check_vectors.py $(TOP_VECTORS)/vectors; } 2>&1 \
	  | tee $(BUILD)/logs/test-refmodel.log
	@python3 mk/summary.py --check $(BUILD)/logs/test-refmodel.log

# The tests of group sampler, with the samples that leave the interpolator checked against double
# precision. They run here and not in test-top, and the tables of the shards are joined so that
# the limits apply to the whole run.
SAMPLER_DIR := $(BUILD)/test-sampler
TEST_TARGETS += test-sampler
COVERAGE_TESTS += test-sampler
.PHONY: test-sampler
test-sampler: top-model
	@mkdir -p $(BUILD)/logs $(SAMPLER_DIR)
	@rm -rf $(BUILD)/logs/test-sampler.log $(SAMPLER_DIR)/*samples*.npy $(SAMPLER_DIR)/attention
	@echo "run test-sampler"
	@$(call kb_model_link,test-sampler,top-model)
	@$(call kb_coverage_clear,test-sampler)
	@# the accuracy is reported also when a test fails, and the check counts the failure
	@status=0; $(call kb_shard_runner,test-sampler,$(TOP_SHARDS)) $(BUILD)/top-model/obj/sim $(VERILATOR_RUN_FLAGS) \
	  $(call kb_coverage_arguments,test-sampler,$(TOP_SHARDS)) +test=@sampler \
	  +sampler_out=$(SAMPLER_DIR)/samples.{shard}.npy +attention_out=$(SAMPLER_DIR)/attention \
	  $(call TOP_TB_ARGUMENTS,test-sampler,.{shard}) > $(SAMPLER_DIR)/tests.log 2>&1 || status=$$?; \
	  { cat $(SAMPLER_DIR)/tests.log; \
	  python3 mk/join_tables.py $(SAMPLER_DIR)/samples.npy $(SAMPLER_DIR)/samples.*.npy; \
	  python3 mk/join_tables.py $(SAMPLER_DIR)/attention_samples.npy $(SAMPLER_DIR)/attention_samples.*.npy; \
	  $(call kb_check_accuracy,$(SAMPLER_DIR),$$status) $(SAMPLER_DIR)/samples.npy; } 2>&1 \
	  | tee $(BUILD)/logs/test-sampler.log
	@python3 mk/summary.py --check $(BUILD)/logs/test-sampler.log
