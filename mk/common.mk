VERILATOR ?= verilator
SLANG ?= slang

LINT_WAIVERS := rtl/lint/verilator.vlt
SLANG_WAIVERS := rtl/lint/slang.f

# Xs from the RAM models and unknown assignments become random values, and every flop
# starts random, so a test sees no state that it did not set up.
# Each generated file is compiled on its own (no output groups), so a mutant recompiles one or
# two files of the model instead of a group as large as the model divided by the core count.
VERILATOR_SIM_FLAGS := --timing --assert -Wall $(LINT_WAIVERS) --x-assign unique \
  --x-initial unique -j $(NPROC) --output-groups 0
VERILATOR_RUN_FLAGS = +verilator+seed+$(SEED) +verilator+rand+reset+2

# Every Verilator test counts lines, branches and cover properties, and each run writes its
# counts below $(BUILD)/NAME/coverage for make coverage. COVERAGE=0 builds without the counters.
COVERAGE ?= 1
VERILATOR_COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user \
  dv/coverage/coverage.vlt)
COVERAGE_TESTS :=

# $(call kb_coverage_clear,NAME) removes the counts of the previous run, and
# $(call kb_coverage_arguments,NAME) points the run at its folder
kb_coverage_dir = $(BUILD)/$(1)/coverage
kb_coverage_clear = rm -rf $(call kb_coverage_dir,$(1)) $(BUILD)/$(1)/cover_points*.txt \
  && mkdir -p $(call kb_coverage_dir,$(1))
kb_coverage_arguments = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(call \
  kb_coverage_dir,$(1))/run$(if $(2),.{shard}).dat)

# $(call kb_shard_runner,NAME,SHARDS): with SHARDS set, the binary runs as that many shards,
# NPROC at a time, each with every SHARDS-th test, and {shard} in its arguments names the shard.
# SHARDS=each gives every registered test its own shard.
kb_shard_runner = $(if $(2),python3 mk/run_shards.py --shards $(2) --jobs $(NPROC) \
  --logs $(BUILD)/$(1)/shards --cover $(BUILD)/$(1)/cover_points.txt \
  --times $(BUILD)/$(1)/times.csv --)

# $(call kb_check_log,NAME): the last closing line of the test's log shows no failure
kb_check_log = python3 mk/summary.py --check $(BUILD)/logs/$(1).log

# $(call kb_verilate,NAME,TOP,ARGUMENTS): C++ of the model in $(BUILD)/NAME/obj, then the binary
# sim. Generated files whose content did not change keep their time, so a copy of the tree
# with one changed RTL line recompiles only the affected part of the model. The words after
# -MAKEFLAGS in ARGUMENTS go to make.
kb_make_flags = $(if $(word 2,$(1)),$(if $(filter -MAKEFLAGS,$(firstword $(1))),$(word 2,$(1)) )$(call \
  kb_make_flags,$(wordlist 2,$(words $(1)),$(1))))

define kb_verilate
mkdir -p $(BUILD)/$(1)/obj; \
python3 mk/keep_times.py save $(BUILD)/$(1)/obj; \
{ $(VERILATOR) $(3) --Mdir $(BUILD)/$(1)/obj -o sim \
  && python3 mk/keep_times.py restore $(BUILD)/$(1)/obj \
  && make --no-print-directory -C $(BUILD)/$(1)/obj -f V$(2).mk -j $(NPROC) \
     $(call kb_make_flags,$(3)) sim; } \
  > $(BUILD)/logs/$(1).build.log 2>&1 || { tail -n 40 $(BUILD)/logs/$(1).build.log; false; }
endef

# Unit testbenches compile without optimization, because at the default -Os their builds take
# 20 to 60 times the CPU time of their runs. At -O0 a build takes about a third of that.
VERILATOR_UNIT_MAKE_FLAGS := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# $(eval $(call kb_verilator_test,NAME,TOP,FILE_LISTS,SOURCES,OPTIONS,RUN_ARGUMENTS))
define kb_verilator_test
TEST_TARGETS += $(1)
COVERAGE_TESTS += $(1)
.PHONY: $(1)
$(1):
	@mkdir -p $(BUILD)/logs $(BUILD)/$(1)
	@rm -f $(BUILD)/logs/$(1).log
	@echo "verilator $(1)"
	@$(call kb_verilate,$(1),$(2),--main --exe --cc $(VERILATOR_SIM_FLAGS) $(VERILATOR_COVERAGE_FLAGS) \
	  --top-module $(2) $(addprefix -f ,$(3)) $(4) $(VERILATOR_UNIT_MAKE_FLAGS) $(5))
	@$(call kb_coverage_clear,$(1))
	@$(BUILD)/$(1)/obj/sim $(VERILATOR_RUN_FLAGS) $(call kb_coverage_arguments,$(1)) $(6) 2>&1 \
	  | tee $(BUILD)/logs/$(1).log
	@$(call kb_check_log,$(1))
endef

# $(eval $(call kb_verilator_harness_test,NAME,TOP,FILE_LISTS,SOURCES_AND_CPP,OPTIONS,RUN_ARGUMENTS[,SHARDS]))
define kb_verilator_harness_test
TEST_TARGETS += $(1)
COVERAGE_TESTS += $(1)
.PHONY: $(1)
$(1):
	@mkdir -p $(BUILD)/logs $(BUILD)/$(1)
	@rm -f $(BUILD)/logs/$(1).log
	@echo "verilator $(1)"
	@$(call kb_verilate,$(1),$(2),--cc --exe $(VERILATOR_SIM_FLAGS) $(VERILATOR_COVERAGE_FLAGS) \
	  --top-module $(2) $(addprefix -f ,$(3)) $(4) $(VERILATOR_UNIT_MAKE_FLAGS) $(5))
	@$(call kb_coverage_clear,$(1))
	@$(call kb_shard_runner,$(1),$(7)) $(BUILD)/$(1)/obj/sim $(VERILATOR_RUN_FLAGS) \
	  $(call kb_coverage_arguments,$(1),$(7)) $(6) 2>&1 | tee $(BUILD)/logs/$(1).log
	@$(call kb_check_log,$(1))
endef

# $(eval $(call kb_verilator_model,NAME,TOP,FILE_LISTS,SOURCES_AND_CPP,OPTIONS)): a model with a C++
# harness, built once in $(BUILD)/NAME for every test that runs it, and under make test before
# the tests start
define kb_verilator_model
TEST_MODELS += $(1)
.PHONY: $(1)
$(1):
	@mkdir -p $(BUILD)/logs
	@echo "verilator $(1)"
	@$(call kb_verilate,$(1),$(2),--cc --exe $(VERILATOR_SIM_FLAGS) $(VERILATOR_COVERAGE_FLAGS) \
	  --top-module $(2) $(addprefix -f ,$(3)) $(4) $(5))
endef

# $(call kb_model_link,NAME,MODEL): $(BUILD)/NAME/obj/sim names the model's binary, where the
# coverage report looks for the binary that wrote a test's counts
kb_model_link = mkdir -p $(BUILD)/$(1)/obj && ln -sfn ../../$(2)/obj/sim $(BUILD)/$(1)/obj/sim

# $(eval $(call kb_verilator_model_test,NAME,MODEL,RUN_ARGUMENTS[,SHARDS])): a test that runs the
# binary of a model declared with kb_verilator_model
define kb_verilator_model_test
TEST_TARGETS += $(1)
COVERAGE_TESTS += $(1)
.PHONY: $(1)
$(1): $(2)
	@mkdir -p $(BUILD)/logs $(BUILD)/$(1)
	@rm -f $(BUILD)/logs/$(1).log
	@echo "run $(1)"
	@$(call kb_model_link,$(1),$(2))
	@$(call kb_coverage_clear,$(1))
	@$(call kb_shard_runner,$(1),$(4)) $(BUILD)/$(2)/obj/sim $(VERILATOR_RUN_FLAGS) \
	  $(call kb_coverage_arguments,$(1),$(4)) $(3) 2>&1 | tee $(BUILD)/logs/$(1).log
	@$(call kb_check_log,$(1))
endef
