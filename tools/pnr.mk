# Tool recipes: layout with laypnr under the OpenROAD flow, equivalence with eqcheck

LAYPNR ?= /usr/local/bin/laypnr
EQCHECK ?= eqcheck
PNR_BUILD ?= small
PNR_UNIT ?= $(TOP)
# A unit laid out alone takes every core; give PNR_CORES=4 when two layouts share the machine
PNR_CORES ?= $(shell nproc)
PNR_EQ_WALL ?= 1800
PNR_EQ_THREADS ?= $(PNR_CORES)

PNR_CONFIG := $(abspath syn/pnr/config.mk)
PNR_SDC := syn/pnr/ism_pnr.sdc
PNR_DIR := $(abspath $(BUILD_DIR))/pnr/$(PNR_BUILD)/$(PNR_UNIT)
PNR_RESULTS := $(PNR_DIR)/results/asap7/$(PNR_UNIT)/base
PNR_LOGS := $(PNR_DIR)/logs/asap7/$(PNR_UNIT)/base
PNR_REPORTS := $(PNR_DIR)/reports/asap7/$(PNR_UNIT)/base
PNR_EQ_DIR := $(PNR_DIR)/equivalence
PNR_EQ_IN := $(PNR_EQ_DIR)/in
PNR_CLOCKS = $(if $(shell grep -l -w i_pclk $(PNR_EQ_IN)/synth.v 2>/dev/null),i_clk i_pclk,i_clk)

# The flow takes the netlist and constraints placed as its own synthesis results; -o keeps its
# synthesis from running again
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	WORK_HOME=$(PNR_DIR) DESIGN_NAME=$(PNR_UNIT) SYNTH_NETLIST_FILES=$(PNR_EQ_IN)/synth.v \
	OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-synth pnr-layout pnr-check equivalence equivalence-reference

.NOTPARALLEL: pnr
pnr: pnr-synth pnr-layout pnr-check

# Synthesize the unit with the layout constraints, keeping the stages for the equivalence check
pnr-synth: rtl/ism_$(PNR_BUILD).f $(PNR_SDC)
	@rm -rf $(PNR_EQ_DIR) $(PNR_RESULTS) $(PNR_LOGS) $(PNR_REPORTS) $(PNR_DIR)/objects
	@mkdir -p $(PNR_EQ_IN) $(PNR_RESULTS)
	@echo "pnr: gatesyn on $(PNR_UNIT), $(PNR_BUILD) build, log $(PNR_DIR)/gatesyn.log"
	sed $(foreach swap,$(SYNTH_SWAP),-e 's|^$(word 1,$(subst =, ,$(swap)))$$|$(word 2,$(subst =, ,$(swap)))|') $< \
		> $(PNR_EQ_IN)/sources.f
	started=$$(date +%s); \
	$(GATESYN) --run-record $(PNR_DIR)/gatesyn.json --top $(PNR_UNIT) \
		$(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
		$(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
		--sdc $(PNR_SDC) --same-polarity --threads $(PNR_CORES) --stages $(PNR_EQ_IN)/stages \
		--stat $(PNR_DIR)/gatesyn_cells.txt -o $(PNR_EQ_IN)/synth.v -f $(PNR_EQ_IN)/sources.f \
		> $(PNR_DIR)/gatesyn.log 2>&1 || { tail -20 $(PNR_DIR)/gatesyn.log; exit 1; }; \
	echo "synthesis_seconds $$(( $$(date +%s) - started ))" > $(PNR_DIR)/times.txt
	@if grep -E 'SDC-00[0-9]' $(PNR_DIR)/gatesyn.log; then echo "pnr: a layout constraint did not apply in synthesis"; exit 1; fi
	cp $(PNR_EQ_IN)/synth.v $(PNR_RESULTS)/1_2_yosys.v
	cp $(PNR_SDC) $(PNR_RESULTS)/1_2_yosys.sdc

# Place and route to GDS under the stock flow, then reports
pnr-layout:
	@echo "pnr: laypnr under the OpenROAD flow, $(PNR_CORES) cores, log $(PNR_DIR)/flow.log"
	started=$$(date +%s); \
	$(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 || { tail -30 $(PNR_DIR)/flow.log; exit 1; }; \
	echo "layout_seconds $$(( $$(date +%s) - started ))" >> $(PNR_DIR)/times.txt

pnr-check:
	$(PYTHON) tools/pnr_check.py --logs $(PNR_LOGS) --reports $(PNR_REPORTS) --flow-log $(PNR_DIR)/flow.log \
		--synth-log $(PNR_DIR)/gatesyn.log --times $(PNR_DIR)/times.txt --corners "WC BC" \
		--title "Layout of $(PNR_UNIT), $(PNR_BUILD) build" --summary $(PNR_DIR)/summary.txt

# Timing of the routed units of the large build, assembled under a synthesized glue netlist
PNR_ASSEMBLY_MODULES := ism_admit ism_alloc ism_audit ism_bank_slice ism_bank_return_group ism_csr ism_egress \
	ism_ingress ism_link ism_power ism_queue ism_reclaim ism_stats ism_write_pipe
PNR_ASSEMBLY_UNITS ?= $(PNR_ASSEMBLY_MODULES)
PNR_ASSEMBLY_LAYOUTS ?= $(abspath $(BUILD_DIR))/pnr/large
PNR_ASSEMBLY_PATHS ?= 20
PNR_ASSEMBLY_DIR := $(abspath $(BUILD_DIR))/pnr/large/assembled
PNR_ASSEMBLY_GLUE := $(PNR_ASSEMBLY_DIR)/glue

.PHONY: pnr-assembled

# Synthesize the glue with every laid-out module as a black box, time the assembly at each
# corner in turn, and write the summary whatever the outcome
pnr-assembled: rtl/ism_large.f $(PNR_SDC)
	@rm -rf $(PNR_ASSEMBLY_DIR)
	@mkdir -p $(PNR_ASSEMBLY_GLUE)
	sed $(foreach swap,$(SYNTH_SWAP),-e 's|^$(word 1,$(subst =, ,$(swap)))$$|$(word 2,$(subst =, ,$(swap)))|') $< \
		> $(PNR_ASSEMBLY_GLUE)/sources.f
	@echo "pnr-assembled: gatesyn on the glue of $(TOP), log $(PNR_ASSEMBLY_GLUE)/gatesyn.log"
	@status=0; \
	$(GATESYN) --run-record $(PNR_ASSEMBLY_GLUE)/gatesyn.json --top $(TOP) \
		$(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
		$(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
		$(foreach module,$(PNR_ASSEMBLY_MODULES),--blackbox $(module)) \
		--sdc $(PNR_SDC) --same-polarity --threads 2 -o $(PNR_ASSEMBLY_GLUE)/glue.v -f $(PNR_ASSEMBLY_GLUE)/sources.f \
		> $(PNR_ASSEMBLY_GLUE)/gatesyn.log 2>&1 || { tail -20 $(PNR_ASSEMBLY_GLUE)/gatesyn.log; status=1; }; \
	if grep -E 'SDC-00[0-9]' $(PNR_ASSEMBLY_GLUE)/gatesyn.log; then \
		echo "pnr-assembled: a constraint did not apply in the glue synthesis"; status=1; fi; \
	for corner in WC BC; do \
		if [ $$status -ne 0 ]; then break; fi; \
		if [ $$corner = WC ]; then libraries="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)"; \
		else libraries="$(subst _SS_,_FF_,$(SYNTH_CELL_LIBS)) $(SYNTH_MACRO_LIBS)"; fi; \
		echo "pnr-assembled: laypnr at $$corner on $(PNR_ASSEMBLY_UNITS) from $(PNR_ASSEMBLY_LAYOUTS)"; \
		ASSEMBLY_CORNER=$$corner ASSEMBLY_LIBS="$$libraries" ASSEMBLY_GLUE=$(PNR_ASSEMBLY_GLUE)/glue.v \
		ASSEMBLY_LAYOUTS=$(PNR_ASSEMBLY_LAYOUTS) ASSEMBLY_MODULES="$(PNR_ASSEMBLY_MODULES)" \
		ASSEMBLY_UNITS="$(PNR_ASSEMBLY_UNITS)" ASSEMBLY_RTL=$(abspath rtl) ASSEMBLY_SDC=$(abspath $(PNR_SDC)) \
		ASSEMBLY_OUT=$(PNR_ASSEMBLY_DIR) ASSEMBLY_PATHS=$(PNR_ASSEMBLY_PATHS) \
		$(LAYPNR) -exit tools/pnr_assembly.tcl > $(PNR_ASSEMBLY_DIR)/laypnr_$$corner.log 2>&1 || status=$$?; \
		grep '^assembly:' $(PNR_ASSEMBLY_DIR)/laypnr_$$corner.log || true; \
	done; \
	$(PYTHON) tools/pnr_assembly.py --out $(PNR_ASSEMBLY_DIR) --status $$status --paths $(PNR_ASSEMBLY_PATHS) \
		--title "Assembled timing of $(TOP), large build" --summary $(PNR_ASSEMBLY_DIR)/summary.txt

PNR_REF = $(GATESYN) ref --top $(PNR_UNIT) $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib))
PNR_REF_DIR := $(PNR_DIR)/reference

# Write the reference of the unit alone, with no layout, and fail if its findings hold an unknown
# value, as the equivalence job does
equivalence-reference: rtl/ism_$(PNR_BUILD).f
	@rm -rf $(PNR_REF_DIR)
	@mkdir -p $(PNR_REF_DIR)
	sed $(foreach swap,$(SYNTH_SWAP),-e 's|^$(word 1,$(subst =, ,$(swap)))$$|$(word 2,$(subst =, ,$(swap)))|') $< \
		> $(PNR_REF_DIR)/sources.f
	@echo "eqcheck: reference of $(PNR_UNIT) from the RTL, findings $(PNR_REF_DIR)/findings.txt"
	$(PNR_REF) --findings $(PNR_REF_DIR)/findings.txt -o $(PNR_REF_DIR)/ref.v -f $(PNR_REF_DIR)/sources.f \
		> $(PNR_REF_DIR)/ref.log 2>&1 || { tail -20 $(PNR_REF_DIR)/ref.log; exit 1; }
	$(PYTHON) tools/eqcheck_job.py --top $(PNR_UNIT) --clocks i_clk --wall $(PNR_EQ_WALL) --threads 1 \
		--findings $(PNR_REF_DIR)/findings.txt --libs $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $(PNR_REF_DIR)/job.yaml
	@echo "eqcheck: the reference of $(PNR_UNIT) holds no unknown value"

# Prove the routed netlist equal to the RTL. eqcheck refuses inputs in its working folder and
# paths through links, so it runs in the real folder with its inputs one level down.
equivalence:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "eqcheck: no routed netlist in $(PNR_RESULTS), run make pnr first"; exit 1; }
	@echo "eqcheck: reference of $(PNR_UNIT) from the RTL"
	$(PNR_REF) --findings $(PNR_EQ_IN)/findings.txt -o $(PNR_EQ_IN)/ref.v -f $(PNR_EQ_IN)/sources.f \
		> $(PNR_EQ_DIR)/ref.log 2>&1 || { tail -20 $(PNR_EQ_DIR)/ref.log; exit 1; }
	cp $(PNR_RESULTS)/6_final.v $(PNR_EQ_IN)/routed.v
	$(PYTHON) tools/eqcheck_job.py --top $(PNR_UNIT) --clocks "$(PNR_CLOCKS)" --wall $(PNR_EQ_WALL) --threads $(PNR_EQ_THREADS) \
		--findings $(PNR_EQ_IN)/findings.txt --libs $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $(PNR_EQ_DIR)/job.yaml
	@echo "eqcheck: $(PNR_UNIT) routed netlist against the RTL, log $(PNR_EQ_DIR)/eqcheck.log"
	cd $$(realpath $(PNR_EQ_DIR)) && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 && status=0 || status=$$?; \
	tail -5 eqcheck.log; \
	if [ $$status -ne 0 ]; then echo "eqcheck: failed with exit code $$status"; exit 1; fi; \
	echo "eqcheck: $(PNR_UNIT) routed netlist equals the RTL"

# Netlist simulations on Poppy, from unknown register values, with the platform's cell models and
# the behavioural models of the memory macros
POPPY ?= poppy
NETLIST_BUILD ?= small
NETLIST_SEED ?= 1
NETLIST_DIR := $(abspath $(BUILD_DIR))/netlist/$(NETLIST_BUILD)
NETLIST_FILE := $(abspath $(BUILD_DIR))/pnr/$(NETLIST_BUILD)/$(TOP)/equivalence/in/synth.v
NETLIST_CELLS := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) $(PLATFORM_DIR)/verilog/stdcell/empty.v
NETLIST_SOURCES = $(shell grep '^+define+' rtl/ism_$(NETLIST_BUILD).f) rtl/ism_pkg.sv $(NETLIST_FILE) \
	$(MEMORY_MODELS) $(foreach cells,$(NETLIST_CELLS),-v $(cells)) dv/netlist/ism_netlist_tb.sv

.PHONY: netlist-reset netlist-test

$(NETLIST_FILE):
	$(MAKE) --no-print-directory pnr-synth PNR_UNIT=$(TOP) PNR_BUILD=$(NETLIST_BUILD)

netlist-reset: NETLIST_TEST := reset
netlist-test: NETLIST_TEST := forward

netlist-reset netlist-test: $(NETLIST_FILE)
	@mkdir -p $(NETLIST_DIR)
	@echo "netlist: $(NETLIST_TEST) test on $(NETLIST_FILE), log $(NETLIST_DIR)/$(NETLIST_TEST).log"
	$(POPPY) sim $(NETLIST_SOURCES) --top ism_netlist_tb -nospecify --seed $(NETLIST_SEED) --threads 2 \
		--cache $(NETLIST_DIR)/cache +ism_netlist_test=$(NETLIST_TEST) > $(NETLIST_DIR)/$(NETLIST_TEST).log 2>&1 && status=0 || status=$$?; \
	grep '^netlist:' $(NETLIST_DIR)/$(NETLIST_TEST).log || true; \
	if [ $$status -ne 0 ] || ! grep -q "^netlist: test $(NETLIST_TEST) PASSED" $(NETLIST_DIR)/$(NETLIST_TEST).log; then \
		tail -20 $(NETLIST_DIR)/$(NETLIST_TEST).log; echo "netlist: $(NETLIST_TEST) test failed, exit code $$status"; exit 1; fi
