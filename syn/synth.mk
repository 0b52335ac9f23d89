# Synthesis of both builds in the OpenROAD flow, run from the repository root

SYNTH_BUILDS := small large
SYNTH_CLASSIFIER_BUILDS := $(addprefix classifier-,$(SYNTH_BUILDS))
SYNTH_PLATFORM_DIR = $(FLOW_HOME)/platforms/ihp-sg13g2
SYNTH_LIBRARY_DIR = $(SYNTH_PLATFORM_DIR)/lib
SYNTH_WORK = $(abspath build/synth-$*)
SYNTH_RESULTS = $(SYNTH_WORK)/results/ihp-sg13g2/bae_$*/base
SYNTH_NETLIST = $(SYNTH_RESULTS)/1_2_yosys.v
SYNTH_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) BAE_BUILD=$* WORK_HOME=$(SYNTH_WORK)

.PHONY: synth synth-classifier $(addprefix synth-,$(SYNTH_BUILDS) $(SYNTH_CLASSIFIER_BUILDS))

synth: $(addprefix synth-,$(SYNTH_BUILDS) $(SYNTH_CLASSIFIER_BUILDS))
synth-classifier: $(addprefix synth-,$(SYNTH_CLASSIFIER_BUILDS))

# Netlist, figures as synthesized and after buffering, and copy check first,
# then the rest of the flow's synthesis stage (the database for layout)
$(addprefix synth-,$(SYNTH_BUILDS)): synth-%:
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@start=$$(date +%s); $(SYNTH_FLOW) $(SYNTH_NETLIST) && \
	  echo "synth-$*: netlist in $$(( $$(date +%s) - start )) s"
	set -o pipefail; BAE_LIBRARY_DIR=$(SYNTH_LIBRARY_DIR) BAE_NETLIST=$(SYNTH_NETLIST) \
	  sta -no_splash -exit syn/synth_report.tcl | tee $(SYNTH_WORK)/synth_report.txt
	set -o pipefail; BAE_PLATFORM_DIR=$(SYNTH_PLATFORM_DIR) BAE_NETLIST=$(SYNTH_NETLIST) \
	  openroad -no_splash -exit syn/synth_repair.tcl | tee $(SYNTH_WORK)/synth_repair.txt
	set -o pipefail; python3 syn/check_copies.py --build $* \
	  --rtlil $(SYNTH_RESULTS)/1_1_yosys_canonicalize.rtlil --netlist $(SYNTH_NETLIST) \
	  --liberty $(SYNTH_LIBRARY_DIR)/sg13g2_stdcell_slow_1p08V_125C.lib \
	  | tee $(SYNTH_WORK)/copy_check.txt
	$(SYNTH_FLOW) synth

# The trigger classifier, once per build, with the same steps
SYNTH_CLASSIFIER_RESULTS = $(SYNTH_WORK)/results/ihp-sg13g2/bae_classifier_$(*:classifier-%=%)/base
SYNTH_CLASSIFIER_NETLIST = $(SYNTH_CLASSIFIER_RESULTS)/1_2_yosys.v
SYNTH_CLASSIFIER_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) BAE_BUILD=$(*:classifier-%=%) BAE_UNIT=bae_classifier \
	WORK_HOME=$(SYNTH_WORK)

$(addprefix synth-,$(SYNTH_CLASSIFIER_BUILDS)): synth-%:
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@start=$$(date +%s); $(SYNTH_CLASSIFIER_FLOW) $(SYNTH_CLASSIFIER_NETLIST) && \
	  echo "synth-$*: netlist in $$(( $$(date +%s) - start )) s"
	set -o pipefail; BAE_TOP=bae_classifier BAE_LIBRARY_DIR=$(SYNTH_LIBRARY_DIR) \
	  BAE_NETLIST=$(SYNTH_CLASSIFIER_NETLIST) \
	  sta -no_splash -exit syn/synth_report.tcl | tee $(SYNTH_WORK)/synth_report.txt
	set -o pipefail; BAE_TOP=bae_classifier BAE_PLATFORM_DIR=$(SYNTH_PLATFORM_DIR) \
	  BAE_NETLIST=$(SYNTH_CLASSIFIER_NETLIST) \
	  openroad -no_splash -exit syn/synth_repair.tcl | tee $(SYNTH_WORK)/synth_repair.txt
	set -o pipefail; python3 syn/check_copies.py --build $(*:classifier-%=%) --top bae_classifier \
	  --rtlil $(SYNTH_CLASSIFIER_RESULTS)/1_1_yosys_canonicalize.rtlil --netlist $(SYNTH_CLASSIFIER_NETLIST) \
	  --liberty $(SYNTH_LIBRARY_DIR)/sg13g2_stdcell_slow_1p08V_125C.lib \
	  | tee $(SYNTH_WORK)/copy_check.txt
	$(SYNTH_CLASSIFIER_FLOW) synth
