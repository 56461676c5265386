# Layout of a unit on the core clock alone (DESIGN_NAME from the caller)

LAYOUT_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
export DESIGN_NAME ?= als_host
export SDC_FILE = $(LAYOUT_HOME)/../als_core.sdc

# The macro share differs by unit, so does the room the core needs
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# The buffer system has 7,807 ports. With the usual halo its register
# files sat 6.5 um from the die's edge, and the ports behind them could
# not be led in through that gap, so its macros keep 10 um around them.
ifeq ($(DESIGN_NAME),als_bufsys)
export MACRO_PLACE_HALO = 10 10
endif

include $(LAYOUT_HOME)/common.mk
