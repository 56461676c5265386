# Layout of a 10G port block

LAYOUT_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
export DESIGN_NAME = als_port_10g
export SDC_FILE = $(LAYOUT_HOME)/../als_port_10g.sdc

export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.65

include $(LAYOUT_HOME)/common.mk
