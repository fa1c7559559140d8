# Harness simulation with Poppy

POPPY ?= poppy

# Poppy prints each failed assertion or $error on a line of its own starting with this word
POPPY_ERROR_LINE := ^ERROR:

# Run a harness testbench once: file list, top, seed, log, parameter settings
# Poppy exits 1 on a failed assertion, and the log is searched as well so that no error line
# passes even where the exit code does not show it.
define harness_sim
command -v $(POPPY) > /dev/null || { echo "harness simulation: $(POPPY) not found"; exit 1; }; \
$(POPPY) sim -f $(1) --top $(2) --seed $(3) $(foreach setting,$(5),-G$(setting)) > $(4) 2>&1 \
	|| { grep -m 5 -A1 '$(POPPY_ERROR_LINE)' $(4) || tail -n 5 $(4); echo "harness simulation: $(2) seed $(3) failed, log $(4)"; exit 1; }; \
! grep -m 5 -A1 '$(POPPY_ERROR_LINE)' $(4) || { echo "harness simulation: $(2) seed $(3) reported errors, log $(4)"; exit 1; }
endef
