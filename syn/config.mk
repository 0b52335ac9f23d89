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

# The trigger classifier (BAE_UNIT=bae_classifier) is synthesized from its own
# file list, with the same SDC
ifeq ($(BAE_UNIT),bae_classifier)
  export DESIGN_NICKNAME = bae_classifier_$(BAE_BUILD)
  export VERILOG_FILES = $(addprefix $(BAE_ROOT)/,$(shell grep '\.sv$$' $(BAE_ROOT)/rtl/bae_classifier_$(BAE_BUILD).f))
  export SYNTH_KEEP_MODULES = \
	bae_reset_sync$$bae_classifier.u_reset \
	bae_link_receiver$$bae_classifier.u_link_receiver \
	bae_decision_sequencer$$bae_classifier.u_decision_sequencer \
	bae_tree_store$$bae_classifier.u_tree_store \
	bae_tree_evaluator$$bae_classifier.u_tree_evaluator \
	bae_score_unit$$bae_classifier.u_score_unit \
	bae_classifier_regs$$bae_classifier.u_classifier_regs
endif

# The classifier's layout keeps the small build's features and schedule with
# fewer trees (BAE_CLASSIFIER_TREES), so that it is laid out whole.
ifneq ($(BAE_CLASSIFIER_TREES),)
  export VERILOG_DEFINES += -DBAE_CLASSIFIER_TREES=$(BAE_CLASSIFIER_TREES)
  export DESIGN_NICKNAME = bae_$(BAE_BUILD)_classifier
endif

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

# Units stay separate modules, so the netlist can be counted unit by unit
# and ABC maps one unit at a time. The names are those the slang frontend
# gives each instance (module$top.instance).
ifeq ($(BAE_UNIT),bae_top)
  export SYNTH_KEEP_MODULES = \
	bae_reset_sync$$bae_top.u_cfg_reset \
	bae_reset_sync$$bae_top.u_core_reset \
	bae_input_capture$$bae_top.u_input_capture \
	bae_sequencer$$bae_top.u_sequencer \
	bae_weight_store$$bae_top.u_weight_store \
	bae_conv_layer$$bae_top.u_mac_array.u_conv_layer \
	bae_dense_layer$$bae_top.u_mac_array.u_dense_layer \
	bae_framer$$bae_top.u_framer \
	bae_i2c_target$$bae_top.u_i2c_target \
	bae_fcmd_decoder$$bae_top.u_fcmd_decoder
endif

# Layout
# The power ring needs a core of at least 100 um, more than the smallest
# units fill at the target utilization.
# The MAC array's weight multiplexers and the weight store's voters left
# thousands of detailed routing violations with their cells packed at the
# platform's placement density of 65%, whatever the die size, so their cells
# are spread to 35% of the area they are placed in.
ifneq ($(filter $(BAE_UNIT),bae_reset_sync bae_fcmd_decoder),)
  export DIE_AREA = 0 0 160 160
  export CORE_AREA = 20 20 140 140
else ifneq ($(filter $(BAE_UNIT),bae_mac_array bae_weight_store bae_classifier),)
  export CORE_UTILIZATION ?= 25
  export PLACE_DENSITY ?= 0.35
  # The platform's global routing script takes only 5% off each layer's
  # capacity, so the global router packed these designs onto Metal2 and Metal3
  # and the detailed router was left with thousands of Metal2 shorts. The
  # flow's own adjustment reserves 40% and pushes wires up to Metal4 and Metal5.
  export FASTROUTE_TCL =
  export ROUTING_LAYER_ADJUSTMENT = 0.40
else
  export CORE_UTILIZATION ?= 40
endif

# At the platform's core margin of 17.5 um the power ring's outer edge and
# its via stacks down to the Metal1 rails end 1.2 um from the die edge, so a
# Metal3 pin on a rail's track had no room to step off it and was left
# with a spacing violation. A margin of 20 um, as on the fixed dies, leaves
# 3.5 um.
export CORE_MARGIN ?= 20

export HOLD_SLACK_MARGIN ?= 0.2

# Figures for make pnr, written after the flow's own final report
export POST_FINAL_REPORT_TCL = $(BAE_ROOT)/syn/pnr_signoff.tcl
