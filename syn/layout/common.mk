# Settings shared by every unit kind

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

# The netlist comes from the unit's own synthesis run
export SYNTH_NETLIST_FILES ?= $(WORK_HOME)/netlist.v

# RAM macros of the RAM wrappers
LAYOUT_MACROS = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 \
  fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
# The LEFs are copies from macro_lefs.py, with M4 supply kept off the pins
export MACRO_LEF_DIR ?= $(WORK_HOME)/macros
export ADDITIONAL_LEFS = $(foreach m,$(LAYOUT_MACROS),$(MACRO_LEF_DIR)/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO ?= 2 2

# Slow and fast corners; the macro views have one corner, which serves both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The reset delays join the constraints before the clock tree, once
# placement has buffered the reset nets. The repairs from there on then
# fix recovery and removal, and the flow writes the delays into the
# constraints of every later step.
export PRE_CTS_TCL = $(LAYOUT_HOME)/../als_resets.sdc

# Worst slack at each corner, wiring and area after the final report
export POST_FINAL_REPORT_TCL = $(LAYOUT_HOME)/final_checks.tcl

export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export TNS_END_PERCENT = 100

# Hold is repaired on estimated wires, and routing moves it a few ps, so
# repair leaves 10 ps. Without a margin a hold miss of 0.2 ps into a macro
# pin was seen.
export HOLD_SLACK_MARGIN = 10
