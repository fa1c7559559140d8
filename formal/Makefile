# Formal proofs

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

SBY ?= sby
BUILD_DIR ?= ../build/formal
PROOF_TIMEOUT ?= 1200
OPEN_TIMEOUT ?= 2400
FORMAL_JOBS ?= 2

# Tasks of the four-bank harness and of the one-bank harness, the longest first
ALLOC_PROOFS := alloc_prove alloc_cover alloc_lists_cover
BANK_PROOFS := alloc_bank_lists_prove alloc_bank_prove alloc_bank_lists_cover

# Tasks of the other units
POWER_PROOFS := power_prove power_cover
RECLAIM_PROOFS := reclaim_share_prove reclaim_share_sleep_prove reclaim_share_cover
AUDIT_PROOFS := audit_bmc audit_cover
QUEUE_PROOFS := queue_bmc queue_cover
COMMIT_PROOFS := commit_prove commit_cover

# Every CI task, the longest first so that the two job slots stay full
PROOFS := alloc_prove alloc_bank_lists_prove audit_bmc queue_bmc queue_cover alloc_bank_prove \
	alloc_bank_lists_cover alloc_lists_cover commit_prove alloc_cover reclaim_share_prove \
	reclaim_share_sleep_prove audit_cover power_prove reclaim_share_cover power_cover commit_cover
OPEN := alloc_lists_prove audit_deep_bmc

# Package copy with a 4-entry free cache, so that frees reach the lists at 8 pages a bank
# The sby files name this path, so it does not follow BUILD_DIR.
LISTS_PACKAGE := ../build/formal/ism_pkg_cache4.sv

# Random simulation of the harnesses' concurrent assertions
SIM_SEEDS ?= 1 2 3 4 5 6
SIM_CYCLES ?= 50000
SIM_COMMON := ../rtl/ism_check_enable.sv ../rtl/ism_look_back.sv ../rtl/ism_alloc_bank.sv
SIM_BENCHES := ism_alloc_sim ism_alloc_bank_sim
ism_alloc_sim_SOURCES := ../rtl/ism_alloc.sv ism_alloc_formal.sv ism_alloc_sim.sv
ism_alloc_bank_sim_SOURCES := ism_alloc_bank_formal.sv ism_alloc_bank_sim.sv

# Benches of the other units, run on the package as it is
UNIT_BENCHES := ism_power_sim ism_reclaim_share_sim ism_audit_sim ism_queue_sim ism_commit_sim
ism_power_sim_SOURCES := ../rtl/ism_check_enable.sv ../rtl/ism_look_back.sv ../rtl/ism_power.sv \
	ism_power_formal.sv ism_power_sim.sv
ism_reclaim_share_sim_SOURCES := ../rtl/ism_check_enable.sv ../rtl/ism_look_back.sv \
	../rtl/ism_secded_encode.sv ../rtl/ism_secded_decode.sv ../rtl/ism_sram_1rw.sv \
	../rtl/ism_link_inject.sv ../rtl/ism_link_scrub.sv ../rtl/ism_light_sleep.sv \
	../rtl/ism_link_bank.sv ../rtl/ism_link.sv ism_reclaim_share_formal.sv ism_reclaim_share_sim.sv
ism_audit_sim_PACKAGE = ../rtl/ism_pkg.sv ../rtl/ism_csr_pkg.sv
ism_reclaim_share_sim_PACKAGE = ../rtl/ism_pkg.sv ../rtl/ism_csr_pkg.sv
ism_audit_sim_SOURCES := ../rtl/ism_check_enable.sv ../rtl/ism_sram_1r1w.sv ../rtl/ism_audit_bank.sv \
	../rtl/ism_audit_scan.sv ../rtl/ism_audit.sv ism_audit_formal.sv ism_audit_sim.sv
ism_queue_sim_SOURCES := ../rtl/ism_check_enable.sv ../rtl/ism_look_back.sv ../rtl/ism_sram_1rw.sv \
	../rtl/ism_sram_1r1w.sv $(addprefix ../rtl/ism_queue_,enqueue.sv place.sv grant.sv heads.sv \
	flush.sv copy_pool.sv copy_store.sv cut_through.sv frame_state.sv release.sv state_part.sv) \
	../rtl/ism_queue.sv ism_queue_formal.sv ism_queue_sim.sv
ism_commit_sim_PACKAGE = $(MARGIN_PACKAGE) ../rtl/ism_csr_pkg.sv
ism_commit_sim_SOURCES := ../rtl/ism_check_enable.sv ../rtl/ism_csr_sum.sv ../rtl/ism_csr_settings.sv \
	../rtl/ism_admit_candidate.sv ism_commit_formal.sv ism_commit_sim.sv

include ../tools/formal_sim.mk

.PHONY: all proofs open sim clean $(PROOFS) $(OPEN)

# Run the two longest proofs side by side, as each solver takes one core
all:
	@started=$$(date +%s); \
	$(MAKE) --no-print-directory -j$(FORMAL_JOBS) --output-sync=target proofs; \
	$(MAKE) --no-print-directory sim; \
	echo "formal: $(words $(PROOFS)) proofs and the harness simulation passed in $$(( $$(date +%s) - started )) s"

proofs: $(PROOFS)

# Tasks kept out of all for their run time
open:
	@$(MAKE) --no-print-directory $(OPEN) PROOF_TIMEOUT=$(OPEN_TIMEOUT)

$(LISTS_PACKAGE): ../rtl/ism_pkg.sv
	@mkdir -p $(dir $@)
	@sed 's/^\(  localparam int FREE_CACHE_DEPTH = \)8;/\14;/' $< > $@.tmp
	@grep -q '^  localparam int FREE_CACHE_DEPTH = 4;' $@.tmp || \
		{ echo "formal: FREE_CACHE_DEPTH = 8 not found in $<"; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

alloc_lists_cover alloc_lists_prove alloc_bank_lists_prove alloc_bank_lists_cover: $(LISTS_PACKAGE)

# Package copy without the commit margin, which is larger than the formal build's 32 pages, so
# that a commit can pass its check and wait pending
MARGIN_PACKAGE := ../build/formal/ism_pkg_margin0.sv

$(MARGIN_PACKAGE): ../rtl/ism_pkg.sv
	@mkdir -p $(dir $@)
	@sed 's/^\(  localparam int COMMIT_MARGIN = \)512;/\10;/' $< > $@.tmp
	@grep -q '^  localparam int COMMIT_MARGIN = 0;' $@.tmp || \
		{ echo "formal: COMMIT_MARGIN = 512 not found in $<"; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

# Copies of the link unit without its concurrent assertions, which the prover's reader refuses
# The sby files name these paths, so they do not follow BUILD_DIR.
STRIPPED_DIR := ../build/formal/stripped
LINK_SOURCES := ism_link.sv ism_link_bank.sv ism_link_inject.sv ism_link_scrub.sv ism_light_sleep.sv
STRIPPED_LINK := $(addprefix $(STRIPPED_DIR)/,$(LINK_SOURCES))

$(STRIPPED_LINK) &: $(addprefix ../rtl/,$(LINK_SOURCES)) strip_assertions.py
	@python3 strip_assertions.py $(STRIPPED_DIR) $(addprefix ../rtl/,$(LINK_SOURCES))

# Run one task under a wall-clock limit and fail unless its status reads PASS
define run_task
@mkdir -p $(BUILD_DIR)
@echo "formal: $(1) task $(2) in $(BUILD_DIR)/$@"
@started=$$(date +%s); \
timeout $(PROOF_TIMEOUT) $(SBY) -f -d $(BUILD_DIR)/$@ $(1) $(2) > $(BUILD_DIR)/$@.log 2>&1 || true; \
echo "formal: $@ took $$(( $$(date +%s) - started )) s"
@grep -h 'summary: *\(engine\|successful\|reached\)' $(BUILD_DIR)/$@.log | cut -c1-160 || true
@grep -q '^PASS' $(BUILD_DIR)/$@/status 2>/dev/null || \
	{ tail -n 5 $(BUILD_DIR)/$@.log; echo "formal: $@ did not pass"; exit 1; }
endef

$(ALLOC_PROOFS) alloc_lists_prove: alloc_%:
	$(call run_task,ism_alloc.sby,$*)

$(BANK_PROOFS): alloc_bank_%:
	$(call run_task,ism_alloc_bank.sby,$*)

$(POWER_PROOFS): power_%:
	$(call run_task,ism_power.sby,$*)

$(RECLAIM_PROOFS): reclaim_share_%: $(STRIPPED_LINK)
	$(call run_task,ism_reclaim_share.sby,$*)

$(AUDIT_PROOFS) audit_deep_bmc: audit_%:
	$(call run_task,ism_audit.sby,$*)

$(QUEUE_PROOFS): queue_%:
	$(call run_task,ism_queue.sby,$*)

$(COMMIT_PROOFS): commit_%: $(MARGIN_PACKAGE)
	$(call run_task,ism_commit.sby,$*)

# Run each harness testbench on both cache depths, one run a seed
sim: $(LISTS_PACKAGE) $(MARGIN_PACKAGE)
	@mkdir -p $(BUILD_DIR)/sim
	@$(foreach bench,$(SIM_BENCHES), \
	for package in ../rtl/ism_pkg.sv $(LISTS_PACKAGE); do \
		name=$(bench).$$(basename $$package .sv); \
		printf '%s\n' +define+ISM_BUILD_FORMAL $$package $(SIM_COMMON) $($(bench)_SOURCES) \
			> $(BUILD_DIR)/sim/$$name.f; \
		for seed in $(SIM_SEEDS); do \
			log=$(BUILD_DIR)/sim/$$name.seed$$seed.log; \
			echo "formal: $(bench) with $$(basename $$package), seed $$seed, $(SIM_CYCLES) cycles"; \
			$(call harness_sim,$(BUILD_DIR)/sim/$$name.f,$(bench),$$seed,$$log,CYCLES=$(SIM_CYCLES)); \
			grep -q '^$(bench): done' $$log || { echo "formal: $$log has no end of run"; exit 1; }; \
			grep '^$(bench): done' $$log; \
		done; \
	done;)
	@$(foreach bench,$(UNIT_BENCHES), \
	printf '%s\n' +define+ISM_BUILD_FORMAL $(or $($(bench)_PACKAGE),../rtl/ism_pkg.sv) $($(bench)_SOURCES) \
		> $(BUILD_DIR)/sim/$(bench).f; \
	for seed in $(SIM_SEEDS); do \
		log=$(BUILD_DIR)/sim/$(bench).seed$$seed.log; \
		echo "formal: $(bench), seed $$seed, $(SIM_CYCLES) cycles"; \
		$(call harness_sim,$(BUILD_DIR)/sim/$(bench).f,$(bench),$$seed,$$log,CYCLES=$(SIM_CYCLES)); \
		grep -q '^$(bench): done' $$log || { echo "formal: $$log has no end of run"; exit 1; }; \
		grep '^$(bench): done' $$log; \
	done;)
	@echo "formal: harness simulation passed, $(words $(SIM_SEEDS)) seeds for each bench and cache depth"

clean:
	rm -rf $(BUILD_DIR)
