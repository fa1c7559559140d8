# Insch-MMU layout on ASAP7

# The design name and the synthesized netlist of the block or unit are given on the make line
export PLATFORM = asap7
export DESIGN_NAME ?= ism_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))ism_pnr.sdc

# Memory macros
export ADDITIONAL_LEFS = \
	$(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = \
	$(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*

# Settings of single units, chosen by the design name, ahead of the defaults below. A value on the
# make line still wins.
# ism_queue is laid out at 30% utilization with a halo of 20 um around its 256 macros, because global
# routing failed at the defaults with congestion up to 427% between the copy-store macros.
ifeq ($(DESIGN_NAME),ism_queue)
export CORE_UTILIZATION ?= 30
export MACRO_PLACE_HALO ?= 20 20
endif
# ism_bank_slice fits its 14 macros with their halos only at 30% utilization.
ifeq ($(DESIGN_NAME),ism_bank_slice)
export CORE_UTILIZATION ?= 30
endif
# ism_link misses hold at the fast corner by 1.5 ps with the default margin of 20 ps.
ifeq ($(DESIGN_NAME),ism_link)
export HOLD_SLACK_MARGIN ?= 50
endif

# Leave a channel on the pin side of each macro for the wires that leave its pins on M4. The
# register files have 210 pins on one 34 um edge.
export MACRO_PLACE_HALO ?= 10 10

# Slow and fast corners, repaired at the slow one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Allow a pin on every track of two layers a side, because a unit has far more ports for its area
# than the block
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export HOLD_SLACK_MARGIN ?= 20

# Keep the reset fan-out out of floorplan repair, time the ports at the registers from the clock
# tree on, reach the macro pins on M4 alone, and check corners and routing at the end
export PRE_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))reset_timed.tcl
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))port_delays_at_registers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))macro_pin_access.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))final_checks.tcl
