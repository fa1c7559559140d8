# Tool recipes: elaboration check with gatesyn, synthesis with gatesyn

GATESYN ?= gatesyn

elab-%: rtl/ism_%.f
	@echo "elab: gatesyn lint on the $* build"
	$(PYTHON) tools/elab.py --filelist $< --top $(TOP) --out $(BUILD_DIR)/elab/$*
