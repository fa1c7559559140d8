# Model checks of the page ownership protocol

MODEL_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(abspath $(MODEL_DIR)/../build/model)
RUMUR ?= rumur
CC ?= cc
THREADS ?= 1
TIME_LIMIT ?= 300

RUMUR_FLAGS := --deadlock-detection stuck --threads $(THREADS)
CFLAGS := -O2 -mcx16

# Runs, each a model with its constants set: model_run and the overrides
RUNS := ownership_abort_flush ownership_link_sweep ownership_link_any \
  pipeline_frame_state pipeline_free_list
ownership_abort_flush_SET := ABORTS=1 FLUSHES=1 LINK_ERRORS=0 SWEEPS=0
ownership_link_sweep_SET := ABORTS=0 FLUSHES=0 LINK_ERRORS=1 SWEEPS=1 LINK_ERROR_FRAME=0
ownership_link_any_SET := ABORTS=0 FLUSHES=0 LINK_ERRORS=1 SWEEPS=0 LINK_ERROR_FRAME=3
pipeline_frame_state_SET := PART=1
pipeline_free_list_SET := PART=2

.PHONY: all ownership pipeline clean $(RUNS)

all: ownership pipeline

ownership: $(filter ownership_%,$(RUNS))

pipeline: $(filter pipeline_%,$(RUNS))

# Set the run's constants in a copy, then generate, compile and check it
define model_run
$(1): $(MODEL_DIR)$(word 1,$(subst _, ,$(1))).m
	@mkdir -p $(BUILD)
	@echo "model: $(1) ($($(1)_SET))"
	@sed $(foreach kv,$($(1)_SET),-e 's/^  $(word 1,$(subst =, ,$(kv))): [0-9]*;/  $(word 1,$(subst =, ,$(kv))): $(word 2,$(subst =, ,$(kv)));/') \
	  $$< > $(BUILD)/$(1).m
	@for kv in $($(1)_SET); do \
	  grep -q "^  $$$${kv%%=*}: $$$${kv#*=};" $(BUILD)/$(1).m \
	    || { echo "model: constant $$$${kv%%=*} not found"; exit 1; }; \
	done
	@$(MAKE) -s -f $(MODEL_DIR)Makefile BUILD=$(BUILD) check NAME=$(1)
endef
$(foreach run,$(RUNS),$(eval $(call model_run,$(run))))

# Generate, compile and run one model in the build folder
.PHONY: check
check:
	@cd $(BUILD) && $(RUMUR) $(RUMUR_FLAGS) $(NAME).m --output $(NAME).c
	@cd $(BUILD) && $(CC) $(CFLAGS) $(NAME).c -o $(NAME) -lpthread 2> $(NAME).cc.log \
	  || { cat $(NAME).cc.log; exit 1; }
	@cd $(BUILD) && start=$$(date +%s); \
	  timeout $(TIME_LIMIT) ./$(NAME) > $(NAME).log 2>&1; status=$$?; \
	  end=$$(date +%s); \
	  states=$$(grep -A2 '^State Space Explored' $(NAME).log | grep -o '[0-9]* states' | tail -1); \
	  if [ $$status -eq 0 ] && grep -q 'No error found' $(NAME).log; then \
	    echo "model: $(NAME) passed, $$states, $$((end - start)) s"; \
	  elif [ $$status -eq 124 ]; then \
	    echo "model: $(NAME) FAILED, time limit of $(TIME_LIMIT) s reached"; exit 1; \
	  else \
	    echo "model: $(NAME) FAILED, see $(BUILD)/$(NAME).log"; \
	    grep -m1 -A2 'error trace for' $(NAME).log; exit 1; \
	  fi

clean:
	rm -rf $(BUILD)
