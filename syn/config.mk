# OpenROAD flow configuration for Baelo-AE, large build unless BAE_BUILD=small
BAE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
BAE_BUILD ?= large

# Layout runs one unit at a time when the whole build is too big for it, so
# the design top is a unit name (BAE_UNIT=bae_weight_store) or bae_top.
BAE_UNIT ?= bae_top

export DESIGN_NAME = $(BAE_UNIT)
ifeq ($(BAE_UNIT),bae_top)
  export DESIGN_NICKNAME = bae_$(BAE_BUILD)
else
  export DESIGN_NICKNAME = bae_$(BAE_BUILD)_$(patsubst bae_%,%,$(BAE_UNIT))
endif
export PLATFORM = ihp-sg13g2

# Sources from the build's file list
export VERILOG_FILES = $(addprefix $(BAE_ROOT)/,$(shell grep '\.sv$$' $(BAE_ROOT)/rtl/bae_$(BAE_BUILD).f))
export VERILOG_INCLUDE_DIRS = $(BAE_ROOT)/rtl
export VERILOG_DEFINES = -DBAE_IHP
ifeq ($(BAE_BUILD),small)
  export VERILOG_DEFINES += -DBAE_SMALL
endif
export SDC_FILE = $(BAE_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

# Layout
# The power ring needs a core of at least 100 um, more than the smallest
# units fill at the target utilization.
ifneq ($(filter $(BAE_UNIT),bae_reset_sync bae_fcmd_decoder),)
  export DIE_AREA = 0 0 160 160
  export CORE_AREA = 20 20 140 140
else
  export CORE_UTILIZATION ?= 40
endif
export HOLD_SLACK_MARGIN ?= 0.2

# Figures for make pnr, written after the flow's own final report
export POST_FINAL_REPORT_TCL = $(BAE_ROOT)/syn/pnr_signoff.tcl
