# Model checks of the page ownership protocol

MODEL_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(abspath $(MODEL_DIR)/../build/model)
RUMUR ?= rumur
CC ?= cc
THREADS ?= 2
TIME_LIMIT ?= 300

RUMUR_FLAGS := --deadlock-detection stuck --threads $(THREADS)
CFLAGS := -O2 -mcx16

# Runs, each a model with its constants set
RUNS := ownership_abort_flush ownership_link_sweep ownership_link_sweep_f1 ownership_link_sweep_f2 \
  ownership_link_any ownership_cut_through pipeline_frame_state pipeline_frame_state_pair \
  pipeline_free_list
ownership_abort_flush_SET := ABORTS=1 FLUSHES=1 LINK_ERRORS=0 SWEEPS=0
ownership_link_sweep_SET := ABORTS=0 FLUSHES=0 LINK_ERRORS=1 SWEEPS=1 LINK_ERROR_FRAME=0
ownership_link_sweep_f1_SET := ABORTS=0 FLUSHES=0 LINK_ERRORS=1 SWEEPS=1 LINK_ERROR_FRAME=1
ownership_link_sweep_f2_SET := ABORTS=0 FLUSHES=0 LINK_ERRORS=1 SWEEPS=1 LINK_ERROR_FRAME=2
ownership_link_any_SET := ABORTS=0 FLUSHES=0 LINK_ERRORS=1 SWEEPS=0 LINK_ERROR_FRAME=3
ownership_cut_through_SET := ABORTS=1 FLUSHES=1 LINK_ERRORS=1 SWEEPS=0 LINK_ERROR_FRAME=2
pipeline_frame_state_SET := PART=1 HEADS=1 HEADS_PER_WORD=1 FRAMES=0 PAIR_KINDS=0 ANY_START=1
pipeline_frame_state_pair_SET := PART=1 HEADS=2 HEADS_PER_WORD=2 FRAMES=3 PAIR_KINDS=1 ANY_START=0 \
  FIXED_START=3611
pipeline_free_list_SET := PART=2

# Deliberate bugs, each undoing one rule of the protocol in a copy of a run.
# The checker must report every one of them.
MUTANTS := lone_release_walks sweep_above_bump sweep_early enqueue_out_of_order \
  writer_end_before_init grant_before_init link_before_commit \
  no_bypass bypass_both_sides no_near_across no_far_across no_near_own init_without_base \
  drop_in_init_cycle combine_counts_one entry_forwarding no_written_flag narrow_count \
  push_during_pop cut_keeps_lists cut_keeps_pushes free_meets_scan
lone_release_walks_RUN := ownership_link_any
lone_release_walks_SED := s/r.stopped := release_fifo\[0\].head_only | /r.stopped := /
sweep_above_bump_RUN := ownership_link_sweep
sweep_above_bump_SED := s/if IndexOf(p) < bump\[BankOf(p)\] then/if true then/
sweep_early_RUN := ownership_link_sweep
sweep_early_SED := s/sweep = SWEEP_WAIT & in_epoch\[sweep_old\] = 0/sweep = SWEEP_WAIT/
enqueue_out_of_order_RUN := ownership_link_any
enqueue_out_of_order_SED := s/return Previous(f) = NO_FRAME | frame/return true | frame/
writer_end_before_init_RUN := ownership_abort_flush
writer_end_before_init_SED := s/^    & frame\[f\].initialized//
grant_before_init_RUN := ownership_link_any
grant_before_init_SED := s/^  & (!Shared(enqueue_frame) | frame\[enqueue_frame\].initialized)//
link_before_commit_RUN := ownership_abort_flush
link_before_commit_SED := s/^    & walker\[q\].linked + 1 < Readable(q)/    \& walker[q].linked < Readable(q) \& walker[q].linked + 1 < CELLS/
no_bypass_RUN := pipeline_frame_state
no_bypass_SED := s/if readers_stage\[2\].valid & readers_stage\[2\].head = s.head then/if false then/
bypass_both_sides_RUN := pipeline_frame_state
bypass_both_sides_SED := /^procedure ReadersDecide/,/^end;/s/^\(    readers_data := ReadersView([^;]*);\)/\1 if writer_stage[2].valid \& writer_stage[2].head = s.head \& writer_stage[2].kind = OP_WRITER_END then writer_data[SlotOf(s.head)].writing := false; end;/
no_near_across_RUN := pipeline_frame_state
no_near_across_SED := /^procedure ReadersDecide/,/^end;/s/s.near_writer/false/;/^procedure WriterDecide/,/^end;/s/s.near_readers/false/;/^procedure GrantDecide/,/^end;/s/s.near_\(writer\|readers\)/false/g
no_far_across_RUN := pipeline_frame_state
no_far_across_SED := /^procedure ReadersDecide/,/^end;/s/s.far_writer/false/;/^procedure WriterDecide/,/^end;/s/s.far_readers/false/;/^procedure GrantDecide/,/^end;/s/s.far_\(writer\|readers\)/false/g
no_near_own_RUN := pipeline_frame_state
no_near_own_SED := /^procedure ReadersDecide/,/^end;/s/s.near_readers/false/;/^procedure WriterDecide/,/^end;/s/s.near_writer/false/
init_without_base_RUN := pipeline_frame_state
init_without_base_SED := s/w.target := (now.ended + s.copies) % COUNT_RANGE;/w.target := s.copies % COUNT_RANGE;/
drop_in_init_cycle_RUN := pipeline_frame_state
drop_in_init_cycle_SED := s/return drop_request.valid & head_env\[drop_request.head\].phase = HEAD_LIVE;/return drop_request.valid \& (head_env[drop_request.head].phase = HEAD_LIVE | (init_request.valid \& init_request.head = drop_request.head \& (!end_request.valid | !writer_turn)));/
combine_counts_one_RUN := pipeline_frame_state
combine_counts_one_SED := s/r.ended := (r.ended + Ends(s)) % COUNT_RANGE;/r.ended := (r.ended + 1) % COUNT_RANGE;/
entry_forwarding_RUN := pipeline_frame_state_pair
entry_forwarding_SED := s/WordOf(\(writer\|readers\)_stage\[2\].head) = WordOf(s.head)/\1_stage[2].head = s.head/
no_written_flag_RUN := pipeline_frame_state
no_written_flag_SED := s/elsif readers_written\[w\] then/elsif true then/
narrow_count_RUN := pipeline_frame_state
narrow_count_SED := s/^  COUNT_BITS: 2;/  COUNT_BITS: 1;/
push_during_pop_RUN := pipeline_free_list
push_during_pop_SED := s/return push_count > 0 & !pop\[l\].busy;/return push_count > 0;/
cut_keeps_lists_RUN := pipeline_free_list
cut_keeps_lists_SED := /-- drop both lists/,/^  end;/d
cut_keeps_pushes_RUN := pipeline_free_list
cut_keeps_pushes_SED := s/^  while push_count > 0 do/  while false do/
free_meets_scan_RUN := pipeline_free_list
free_meets_scan_SED := s/(free < scan_before | (access = ACCESS_SCAN & free = scan_before))/free < scan_before/

.PHONY: all ownership pipeline mutants clean check $(RUNS) $(addprefix mutant_,$(MUTANTS))

all: ownership pipeline

ownership: $(filter ownership_%,$(RUNS))

pipeline: $(filter pipeline_%,$(RUNS))

mutants: $(addprefix mutant_,$(MUTANTS))

# Write a run's copy of its model with the constants set
define configure
	@mkdir -p $(BUILD)
	@sed $(foreach kv,$($(1)_SET),-e 's/^  $(word 1,$(subst =, ,$(kv))): [0-9]*;/  $(word 1,$(subst =, ,$(kv))): $(word 2,$(subst =, ,$(kv)));/') \
	  $(MODEL_DIR)$(word 1,$(subst _, ,$(1))).m > $(2)
	@for kv in $($(1)_SET); do \
	  grep -q "^  $$$${kv%%=*}: $$$${kv#*=};" $(2) \
	    || { echo "model: constant $$$${kv%%=*} not found"; exit 1; }; \
	done
endef

define model_run
$(1): $(MODEL_DIR)$(word 1,$(subst _, ,$(1))).m
	@echo "model: $(1) ($($(1)_SET))"
	$(call configure,$(1),$(BUILD)/$(1).m)
	@$(MAKE) -s -f $(MODEL_DIR)Makefile BUILD=$(BUILD) check NAME=$(1) EXPECT=pass
endef
$(foreach run,$(RUNS),$(eval $(call model_run,$(run))))

define mutant_run
mutant_$(1): $(MODEL_DIR)$(word 1,$(subst _, ,$($(1)_RUN))).m
	@echo "model: mutant $(1) of $($(1)_RUN)"
	$(call configure,$($(1)_RUN),$(BUILD)/mutant_$(1).base.m)
	@sed -e '$($(1)_SED)' $(BUILD)/mutant_$(1).base.m > $(BUILD)/mutant_$(1).m
	@if cmp -s $(BUILD)/mutant_$(1).base.m $(BUILD)/mutant_$(1).m; then \
	  echo "model: mutant $(1) FAILED, the change does not apply"; exit 1; fi
	@$(MAKE) -s -f $(MODEL_DIR)Makefile BUILD=$(BUILD) check NAME=mutant_$(1) EXPECT=error
endef
$(foreach mutant,$(MUTANTS),$(eval $(call mutant_run,$(mutant))))

# Generate, compile and run one model in the build folder. EXPECT=pass needs
# no error, EXPECT=error needs an error trace, and a time-out fails either.
check:
	@cd $(BUILD) && $(RUMUR) $(RUMUR_FLAGS) $(NAME).m --output $(NAME).c
	@cd $(BUILD) && $(CC) $(CFLAGS) $(NAME).c -o $(NAME) -lpthread 2> $(NAME).cc.log \
	  || { cat $(NAME).cc.log; exit 1; }
	@cd $(BUILD) && start=$$(date +%s); \
	  timeout $(TIME_LIMIT) ./$(NAME) > $(NAME).log 2>&1; status=$$?; \
	  end=$$(date +%s); \
	  explored=$$(grep -A2 '^State Space Explored' $(NAME).log | tail -1); \
	  states=$$(echo "$$explored" | grep -o '[0-9]* states' | tail -1); \
	  rules=$$(echo "$$explored" | grep -o '[0-9]* rules fired' | tail -1); \
	  found=$$(grep -m1 -A2 'error trace for' $(NAME).log | sed -n 3p | sed 's/^[[:space:]]*//'); \
	  if [ $$status -eq 124 ]; then \
	    echo "model: $(NAME) FAILED, time limit of $(TIME_LIMIT) s reached"; exit 1; \
	  elif [ "$(EXPECT)" = pass ] && [ $$status -eq 0 ] && grep -q 'No error found' $(NAME).log \
	       && [ -n "$$states" ] && [ -n "$$rules" ]; then \
	    echo "model: $(NAME) passed, $$states, $$rules, $$((end - start)) s"; \
	  elif [ "$(EXPECT)" = error ] && [ $$status -eq 1 ] && [ -n "$$found" ]; then \
	    echo "model: $(NAME) caught, $$((end - start)) s: $$found"; \
	  else \
	    echo "model: $(NAME) FAILED, see $(BUILD)/$(NAME).log"; \
	    if [ -n "$$found" ]; then echo "  $$found"; fi; exit 1; \
	  fi

clean:
	rm -rf $(BUILD)
