# Tool recipes: elaboration check with gatesyn, synthesis with gatesyn

GATESYN ?= gatesyn

elab-%: rtl/ism_%.f
	@echo "elab: gatesyn lint on the $* build"
	$(PYTHON) tools/elab.py --filelist $< --top $(TOP) --out $(BUILD_DIR)/elab/$*

SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_FILELIST := $(SYNTH_DIR)/ism_$(SYNTH_BUILD).f

synth: rtl/ism_$(SYNTH_BUILD).f $(SYNTH_SDC) synth-memories
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: gatesyn on the $(SYNTH_BUILD) build, $(SYNTH_SDC), log $(SYNTH_DIR)/gatesyn.log"
	sed $(foreach swap,$(SYNTH_SWAP),-e 's|^$(word 1,$(subst =, ,$(swap)))$$|$(word 2,$(subst =, ,$(swap)))|') $< > $(SYNTH_FILELIST)
	rm -f $(SYNTH_DIR)/record.json
	started=$$(date +%s); \
	$(GATESYN) --run-record $(SYNTH_DIR)/record.json tools/synth.tcl $(TOP) $(SYNTH_FILELIST) $(SYNTH_SDC) \
		$(SYNTH_DIR)/$(TOP).v $(JOBS) "$(SYNTH_DONT_USE)" "$(SYNTH_BLACKBOXES)" $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) \
		> $(SYNTH_DIR)/gatesyn.log 2>&1 || { tail -20 $(SYNTH_DIR)/gatesyn.log; exit 1; }; \
	$(PYTHON) tools/synth_report.py $(SYNTH_DIR)/gatesyn.log $(SYNTH_DIR)/record.json $(SYNTH_DIR)/summary.txt \
		"Synthesis of $(TOP), $(SYNTH_BUILD) build, ASAP7 slow corner, $(SYNTH_SDC)" \
		--top-rtl rtl/$(TOP).sv --seconds $$(( $$(date +%s) - started ))
