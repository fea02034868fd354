RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_TIMEOUT ?= 300
PROTOCOL_MODELS := gather_msgs gather_pipe scoreboard
PROTOCOL_RUNS := $(addprefix model-,$(PROTOCOL_MODELS))

MODEL_TARGETS += $(PROTOCOL_RUNS)

.PHONY: $(PROTOCOL_RUNS)

# every run starts from an empty folder and must end with no error within the time limit
$(PROTOCOL_RUNS): model-%: dv/protocol/%.m
	@rm -rf $(BUILD)/protocol/$*
	@mkdir -p $(BUILD)/protocol/$* $(BUILD)/logs
	@$(RUMUR) --quiet $< --output $(BUILD)/protocol/$*/$*.c
	@$(MODEL_CC) -std=c11 -O2 -mcx16 $(BUILD)/protocol/$*/$*.c -o $(BUILD)/protocol/$*/verifier -lpthread
	@start=$$(date +%s); status=0; \
	timeout $(MODEL_TIMEOUT) $(BUILD)/protocol/$*/verifier > $(BUILD)/logs/$@.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	states=$$(awk '/^[[:space:]]*[0-9]+ states,/ { print $$1 }' $(BUILD)/logs/$@.log); \
	if [[ $$status -eq 124 ]]; then \
	  echo "$@: did not finish within $(MODEL_TIMEOUT) s"; exit 1; \
	elif [[ $$status -ne 0 ]] || ! grep -q 'No error found' $(BUILD)/logs/$@.log; then \
	  grep -A3 -E 'error trace for|not hit' $(BUILD)/logs/$@.log | head -n 20; \
	  echo "$@: FAIL (exit $$status, see $(BUILD)/logs/$@.log)"; exit 1; \
	else \
	  echo "$@: PASS, $$states states, $$seconds s"; \
	fi
