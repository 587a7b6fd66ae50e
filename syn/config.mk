# Ophiuroid-BDT layout settings

# Design and platform
export DESIGN_NAME = oph_top
export PLATFORM = asap7

# Netlist and constraints
# The netlist comes from the project's own synthesis run, so the flow skips its synthesis.
export SYNTH_NETLIST_FILES ?= $(dir $(DESIGN_CONFIG))../build/pnr/synth/oph_top.v
export SDC_FILE = $(dir $(DESIGN_CONFIG))oph_top.sdc

# Model RAM, record FIFO and second-channel record macros
export ADDITIONAL_LEFS = \
	$(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
	$(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = \
	$(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib

# The macros have no GDS of their own, only their LEF views.
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
# The macro libraries hold one corner, so both corners read them.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The margin leaves a channel between the pins on the die edge and macros set against the core
# edge. With 2 um, the router left violations at the pins of the record FIFO register files,
# which sat on the bottom edge of the core among 330 pins.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 10

# Macro placement
# The halo soft-blocks 8 um round each macro, which thins the cells beside the macro pin rows
# and keeps a routing channel beside the pin edges of the two record FIFO register files.
export MACRO_PLACE_HALO = 8 8

# Placement
export PLACE_DENSITY = 0.45

# Timing repair
# Hold is repaired with a 20 ps margin, because the extraction after routing gives a little
# less hold slack than the estimates that repair works from.
export HOLD_SLACK_MARGIN = 20

# Per-corner sign-off figures
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
