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
SYNTH_MACRO_LIBS := $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib

# Cells the platform keeps out of synthesis
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_BUILD := large
SYNTH_SDC := syn/ism_top.sdc

# The single-port wrapper is replaced by its macro mapping
SYNTH_SWAP := rtl/ism_sram_1rw.sv=syn/macros/ism_sram_1rw.sv

# The platform has no two-port macro deep enough for the frame state (2048 words), so the
# two-port wrapper stays a black box with no area; tools/README.rst gives the timing at its pins
SYNTH_BLACKBOXES := ism_sram_1r1w
