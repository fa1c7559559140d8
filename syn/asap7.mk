# ASAP7 synthesis settings

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM

# Slow corner standard cells at regular threshold, then the memory macros
SYNTH_CELL_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS := \
	$(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
	$(ASAP7_LIB_DIR)/fakeregfile_128x64.lib \
	$(ASAP7_LIB_DIR)/fakeregfile_64x64.lib \
	$(ASAP7_LIB_DIR)/fakeregfile_32x46.lib

# Cells the platform keeps out of synthesis
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_BUILD := large
SYNTH_SDC := syn/ism_top.sdc

# Both memory wrappers are replaced by their macro mappings, and the clock-gate wrapper by the
# platform's integrated clock gate, which the source instantiates past the cells kept out above
SYNTH_SWAP := \
	rtl/ism_sram_1rw.sv=syn/macros/ism_sram_1rw.sv \
	rtl/ism_sram_1r1w.sv=syn/macros/ism_sram_1r1w.sv \
	rtl/ism_clock_gate.sv=syn/macros/ism_clock_gate.sv
SYNTH_BLACKBOXES :=

# Check the mapped wrappers and the behavioural ones against a reference in simulation, with
# behavioural models of the macros, before synthesis takes the mapped ones
MEMORY_CHECK_DIR := $(BUILD_DIR)/synth/memories
MEMORY_CHECK_SOURCES := syn/macros/check/ism_sram_1r1w_check.sv syn/macros/check/ism_sram_1rw_check.sv \
	syn/macros/check/ism_sram_check_tb.sv
MEMORY_MODELS := syn/macros/models/fakeram7_2048x39.sv syn/macros/models/fakeregfile_128x64.sv \
	syn/macros/models/fakeregfile_64x64.sv syn/macros/models/fakeregfile_32x46.sv

.PHONY: synth-memories
synth-memories:
	@mkdir -p $(MEMORY_CHECK_DIR)
	@echo "synth: checking the mapped memory wrappers in $(MEMORY_CHECK_DIR)/mapped"
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) --top-module ism_sram_check_tb \
		-Mdir $(MEMORY_CHECK_DIR)/mapped syn/macros/ism_sram_1r1w.sv syn/macros/ism_sram_1rw.sv $(MEMORY_MODELS) \
		$(MEMORY_CHECK_SOURCES) > $(MEMORY_CHECK_DIR)-mapped.log 2>&1 || { tail -20 $(MEMORY_CHECK_DIR)-mapped.log; exit 1; }
	$(MEMORY_CHECK_DIR)/mapped/Vism_sram_check_tb
	@echo "synth: checking the behavioural memory wrappers in $(MEMORY_CHECK_DIR)/behavioural"
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) --top-module ism_sram_check_tb \
		-Mdir $(MEMORY_CHECK_DIR)/behavioural rtl/ism_sram_1r1w.sv rtl/ism_sram_1rw.sv \
		$(MEMORY_CHECK_SOURCES) > $(MEMORY_CHECK_DIR)-behavioural.log 2>&1 || { tail -20 $(MEMORY_CHECK_DIR)-behavioural.log; exit 1; }
	$(MEMORY_CHECK_DIR)/behavioural/Vism_sram_check_tb
