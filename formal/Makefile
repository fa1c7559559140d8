# Formal proofs

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

SBY ?= sby
BUILD_DIR ?= ../build/formal
PROOFS := alloc_bmc

.PHONY: all clean $(PROOFS)

all: $(PROOFS)
	@echo "formal: $(words $(PROOFS)) proofs passed ($(PROOFS))"

# Run one task and fail unless its status reads PASS
$(PROOFS): alloc_%:
	@mkdir -p $(BUILD_DIR)
	@echo "formal: ism_alloc.sby task $* in $(BUILD_DIR)/$@"
	@$(SBY) -f -d $(BUILD_DIR)/$@ ism_alloc.sby $* > $(BUILD_DIR)/$@.log 2>&1 || true
	@tail -3 $(BUILD_DIR)/$@.log
	@grep -q '^PASS' $(BUILD_DIR)/$@/status || { echo "formal: $@ did not pass"; exit 1; }

clean:
	rm -rf $(BUILD_DIR)
