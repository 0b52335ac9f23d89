# OpenROAD flow configuration for Baelo-AE, large build unless BAE_BUILD=small
BAE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
BAE_BUILD ?= large

export DESIGN_NAME = bae_top
export DESIGN_NICKNAME = bae_$(BAE_BUILD)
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
export CORE_UTILIZATION = 40
export HOLD_SLACK_MARGIN = 0.2
