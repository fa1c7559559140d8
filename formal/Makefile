# Formal proofs

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

SBY ?= sby
BUILD_DIR ?= ../build/formal
PROOFS := alloc_bmc alloc_cover
OPEN := alloc_induction alloc_cover_deep

.PHONY: all open clean $(PROOFS) $(OPEN)

all: $(PROOFS)
	@echo "formal: $(words $(PROOFS)) proofs passed ($(PROOFS))"

# Tasks that do not finish yet, kept out of all
open: $(OPEN)

# Run one task and fail unless its status reads PASS
$(PROOFS) $(OPEN): alloc_%:
	@mkdir -p $(BUILD_DIR)
	@echo "formal: ism_alloc.sby task $* in $(BUILD_DIR)/$@"
	@$(SBY) -f -d $(BUILD_DIR)/$@ ism_alloc.sby $* > $(BUILD_DIR)/$@.log 2>&1 || true
	@tail -3 $(BUILD_DIR)/$@.log
	@grep -q '^PASS' $(BUILD_DIR)/$@/status || { echo "formal: $@ did not pass"; exit 1; }

clean:
	rm -rf $(BUILD_DIR)
