# Power at the typical corner with switching activity from 1,000 frames of shower traffic
POWER_BUILDS ?= small large
POWER_LIBERTY = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib
POWER_CASE := power_shower
POWER_PERIOD := 15.625

# Targets of the specification, in mW
POWER_TARGET_large := 25
POWER_TARGET_small := 8

# Window of 1,000 frame slots, once the lanes have locked and the pipeline is full
POWER_START := 400
POWER_CYCLES := 8000

# Netlists measured: place is the one placement starts from and decides the
# target, synth the netlist as synthesized, for comparison
POWER_NETLISTS := place synth
POWER_LABEL_place := placement start
POWER_LABEL_synth := as synthesized

# The trigger classifier is measured after the autoencoder, on the same
# stream. Its targets are those of its specification, in mW.
POWER_CLASSIFIER_BUILDS ?= small large
POWER_CLASSIFIER_TARGET_small := 1
POWER_CLASSIFIER_TARGET_large := 2

.PHONY: power $(addprefix power-,$(POWER_BUILDS)) $(addprefix power-classifier-,$(POWER_CLASSIFIER_BUILDS))

# Every build runs even when an earlier one misses its target
power:
	@failed=0; \
	for build in $(POWER_BUILDS) $(addprefix classifier-,$(POWER_CLASSIFIER_BUILDS)); do \
	  $(MAKE) --no-print-directory power-$$build || failed=1; \
	done; \
	test $$failed -eq 0

# The report of a build holds both netlists
define POWER_BUILD_RULE
power-$(1): $(foreach netlist,$(POWER_NETLISTS),build/power-$(1)/$(netlist)/power.txt) \
    $(if $(filter place,$(POWER_NETLISTS)),build/power-$(1)/place/mac_split.txt build/power-$(1)/place/operand_stats.txt)
	@cat $$(filter %/power.txt,$$^) > build/power-$(1)/power.txt
	@cat $$(filter-out %/power.txt,$$^)
	@grep -h "^power " $$(filter %/power.txt,$$^)
	@grep -q "^power $(1), placement start: .* under the target" build/power-$(1)/place/power.txt
endef
$(foreach build,$(POWER_BUILDS),$(eval $(call POWER_BUILD_RULE,$(build))))

build/power-%/scenario.txt: dv/tests/cases/$(POWER_CASE).py dv/model/scenario.py
	@mkdir -p $(@D)
	$(PYTHON) dv/model/scenario.py $< $* $@

# Both netlists are flattened by OpenROAD, as layout reads them
define POWER_NETLIST_RULES
build/power-%/$(1)/netlist.v: build/netlist-%/netlist.v syn/place_start.tcl
	@mkdir -p $$(@D)
	@test -d "$$(FLOW_HOME)" || { echo "FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	BAE_STEPS=$(1) BAE_PLATFORM_DIR=$$(FLOW_HOME)/platforms/ihp-sg13g2 BAE_NETLIST=$$< BAE_WRITE=$$@.part \
	  openroad -no_splash -exit syn/place_start.tcl > $$(@D)/netlist.log 2>&1 || { tail -n 20 $$(@D)/netlist.log; exit 1; }
	@grep "^place start:" $$(@D)/netlist.log
	mv $$@.part $$@

build/power-%/$(1)/bae_netlist_access.svh: build/power-%/$(1)/netlist.v build/netlist-%/netlist.v \
    dv/netlist/bae_netlist.py dv/tb/bae_upset_targets.py rtl/bae_%.f $(wildcard rtl/*.sv)
	$$(PYTHON) dv/netlist/bae_netlist.py build/netlist-$$*/netlist.v --build $$* --file-list rtl/bae_$$*.f \
	  --verilator $$(VERILATOR) --flattened $$< --icarus $$@ --units $$(@D)/units.txt

build/power-%/$(1)/bae_netlist_tb.vvp: build/power-%/$(1)/netlist.v build/power-%/$(1)/bae_netlist_access.svh \
    dv/netlist/bae_netlist_tb.sv dv/netlist/bae_netlist_words.svh dv/netlist/bae_netlist_run.svh
	$$(call netlist_icarus,$$@,$$(@D),$$<)

# The run is checked against the model as well, and its nets are then
# named after the pins that drive them
build/power-%/$(1)/activity.vcd: build/power-%/$(1)/bae_netlist_tb.vvp build/power-%/scenario.txt \
    dv/power/vcd_pins.py
	$$(VVP) -n $$< +scenario=build/power-$$*/scenario.txt +trace=$$(@D)/trace.txt +vcd=$$(@D)/nets.vcd \
	  +vcd_start=$$(POWER_START) +vcd_cycles=$$(POWER_CYCLES) > $$(@D)/sim.log 2>&1 \
	  || { tail -n 20 $$(@D)/sim.log; exit 1; }
	$$(PYTHON) dv/model/bae_model.py build/power-$$*/scenario.txt $$(@D)/trace.txt > $$(@D)/model.log 2>&1 \
	  || { tail -n 20 $$(@D)/model.log; exit 1; }
	@tail -n 1 $$(@D)/model.log
	$$(PYTHON) dv/power/vcd_pins.py $$(@D)/nets.vcd $$(@D)/netlist.v $$@.part
	rm $$(@D)/nets.vcd
	mv $$@.part $$@

build/power-%/$(1)/power.txt: build/power-%/$(1)/activity.vcd build/power-%/$(1)/bae_netlist_access.svh syn/power.tcl
	set -o pipefail; BAE_BUILD=$$* BAE_NETLIST_LABEL="$(POWER_LABEL_$(1))" BAE_LIBERTY=$$(POWER_LIBERTY) \
	  BAE_NETLIST=$$(@D)/netlist.v BAE_UNITS=$$(@D)/units.txt BAE_POWER_TARGET_MW=$$(POWER_TARGET_$$*) \
	  BAE_ACTIVITY=$$< BAE_VCD_SCOPE=bae_netlist_tb/dut BAE_INSTANCE_POWER=$$(@D)/instances.txt \
	  sta -no_splash -exit syn/power.tcl 2>&1 | tee $$@.part
	mv $$@.part $$@

# The MAC array split into its parts, and the operand statistics of the same
# run from the model
build/power-%/$(1)/mac_split.txt: build/power-%/$(1)/power.txt dv/power/mac_split.py
	$$(PYTHON) dv/power/mac_split.py $$(@D)/netlist.v $$(@D)/instances.txt $$@.part --build $$* \
	  --label "$(POWER_LABEL_$(1))" > $$(@D)/mac_split.log 2>&1 || { tail -n 20 $$(@D)/mac_split.log; exit 1; }
	@tail -n 1 $$(@D)/mac_split.log
	mv $$@.part $$@

build/power-%/$(1)/operand_stats.txt: build/power-%/$(1)/activity.vcd dv/power/operand_stats.py dv/model/bae_model.py
	$$(PYTHON) dv/power/operand_stats.py build/power-$$*/scenario.txt $$(@D)/trace.txt $$@.part \
	  --start $$(POWER_START) --cycles $$(POWER_CYCLES) > $$(@D)/operand_stats.log 2>&1 \
	  || { tail -n 20 $$(@D)/operand_stats.log; exit 1; }
	mv $$@.part $$@
endef
$(foreach netlist,$(POWER_NETLISTS),$(eval $(call POWER_NETLIST_RULES,$(netlist))))

.PRECIOUS: build/power-%/scenario.txt $(foreach netlist,$(POWER_NETLISTS),build/power-%/$(netlist)/netlist.v \
  build/power-%/$(netlist)/bae_netlist_access.svh build/power-%/$(netlist)/bae_netlist_tb.vvp \
  build/power-%/$(netlist)/activity.vcd)

# Trigger classifier
# The classifier reads the link stream that the autoencoder's model makes
# from the same case, with an autoencoder swap in the window. It leaves reset
# POWER_CLASSIFIER_OFFSET cycles before that stream starts, so that its
# CONTROL write is over first, and its window is the autoencoder's window
# shifted by as much.
POWER_CLASSIFIER_OFFSET := 2048
POWER_CLASSIFIER_START := $(shell echo $$(($(POWER_START) + $(POWER_CLASSIFIER_OFFSET))))
POWER_CLASSIFIER_SCRIPT := dv/classifier/power/classifier_power.py

# Another netlist can be named with CLASSIFIER_NETLIST_small=...
# or CLASSIFIER_NETLIST_large=...
CLASSIFIER_NETLIST_small ?= $(BUILD_DIR)/synth-classifier-small/results/ihp-sg13g2/bae_classifier_small/base/1_2_yosys.v
CLASSIFIER_NETLIST_large ?= $(BUILD_DIR)/synth-classifier-large/results/ihp-sg13g2/bae_classifier_large/base/1_2_yosys.v

define POWER_CLASSIFIER_BUILD_RULE
power-classifier-$(1): $(foreach netlist,$(POWER_NETLISTS),build/classifier/power-$(1)/$(netlist)/power.txt)
	@cat $$^ > build/classifier/power-$(1)/power.txt
	@grep -h "^power " $$^
	@grep -q "^power classifier-$(1), placement start: .* under the target" build/classifier/power-$(1)/place/power.txt
endef
$(foreach build,$(POWER_CLASSIFIER_BUILDS),$(eval $(call POWER_CLASSIFIER_BUILD_RULE,$(build))))

.SECONDEXPANSION:

build/classifier/netlist-%/netlist.v: $$(CLASSIFIER_NETLIST_$$*)
	@mkdir -p $(@D)
	cp $< $@

build/classifier/power-%/scenario.txt: $(POWER_CLASSIFIER_SCRIPT) dv/tests/cases/$(POWER_CASE).py $(CLS_MODEL_SOURCES)
	@mkdir -p $(@D)
	$(PYTHON) $(POWER_CLASSIFIER_SCRIPT) scenario $* $(@D) --offset $(POWER_CLASSIFIER_OFFSET) \
	  > $(@D)/scenario.log 2>&1 || { tail -n 20 $(@D)/scenario.log; exit 1; }
	@cat $(@D)/scenario.log

# The RTL run in the classifier's own testbench, checked by the model, gives
# the I2C lines of every cycle, which the netlist bench replays
build/classifier/power-%/ports.txt: build/classifier/tb-%/bae_classifier_tb build/classifier/power-%/scenario.txt
	@mkdir -p $(@D)/rtl
	timeout $(CLS_SIM_TIMEOUT) $< +scenario=$(@D)/scenario.txt +trace=$(@D)/rtl/trace.txt \
	  $(call SIM_COVERAGE_ARGS,$(@D)/rtl) +verilator+rand+reset+2 +verilator+seed+1 > $(@D)/rtl/sim.log 2>&1 \
	  || { tail -n 20 $(@D)/rtl/sim.log; exit 1; }
	$(PYTHON) $(CLS_MODEL) $(@D)/scenario.txt $(@D)/rtl/trace.txt > $(@D)/rtl/model.log 2>&1 \
	  || { tail -n 20 $(@D)/rtl/model.log; exit 1; }
	$(PYTHON) $(POWER_CLASSIFIER_SCRIPT) stimulus $(@D)/rtl/trace.txt $@.part
	mv $@.part $@

define POWER_CLASSIFIER_NETLIST_RULES
build/classifier/power-%/$(1)/netlist.v: build/classifier/netlist-%/netlist.v syn/place_start.tcl
	@mkdir -p $$(@D)
	@test -d "$$(FLOW_HOME)" || { echo "FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	BAE_TOP=bae_classifier BAE_STEPS=$(1) BAE_PLATFORM_DIR=$$(FLOW_HOME)/platforms/ihp-sg13g2 BAE_NETLIST=$$< \
	  BAE_WRITE=$$@.part openroad -no_splash -exit syn/place_start.tcl > $$(@D)/netlist.log 2>&1 \
	  || { tail -n 20 $$(@D)/netlist.log; exit 1; }
	@grep "^place start:" $$(@D)/netlist.log
	mv $$@.part $$@

build/classifier/power-%/$(1)/bae_classifier_netlist_access.svh: build/classifier/power-%/$(1)/netlist.v \
    build/classifier/netlist-%/netlist.v dv/classifier/power/classifier_netlist.py dv/netlist/bae_netlist.py \
    rtl/bae_classifier_%.f $(wildcard rtl/*.sv)
	$$(PYTHON) dv/classifier/power/classifier_netlist.py build/classifier/netlist-$$*/netlist.v --build $$* \
	  --file-list rtl/bae_classifier_$$*.f --verilator $$(VERILATOR) --flattened $$< --icarus $$@ \
	  --units $$(@D)/units.txt

build/classifier/power-%/$(1)/bae_classifier_netlist_tb.vvp: build/classifier/power-%/$(1)/netlist.v \
    build/classifier/power-%/$(1)/bae_classifier_netlist_access.svh dv/classifier/power/bae_classifier_netlist_tb.sv \
    dv/netlist/bae_netlist_words.svh dv/netlist/bae_netlist_run.svh
	@test -d "$$(NETLIST_CELLS)" || { echo "no cell models; is PDK_ROOT set?"; exit 1; }
	$$(IVERILOG) -g2012 -gno-specify -o $$@ -s bae_classifier_netlist_tb -I $$(@D) -I dv/netlist \
	  dv/classifier/power/bae_classifier_netlist_tb.sv $$< $$(NETLIST_CELLS)/sg13g2_udp.v \
	  $$(NETLIST_CELLS)/sg13g2_stdcell.v > $$(@D)/build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $$(@D)/build.log | tail -n 40; exit 1; }

# The netlist's trace is checked by the classifier model bit for bit
build/classifier/power-%/$(1)/activity.vcd: build/classifier/power-%/$(1)/bae_classifier_netlist_tb.vvp \
    build/classifier/power-%/scenario.txt build/classifier/power-%/ports.txt dv/power/vcd_pins.py
	$$(VVP) -n $$< +scenario=build/classifier/power-$$*/scenario.txt +ports=build/classifier/power-$$*/ports.txt \
	  +trace=$$(@D)/trace.txt +vcd=$$(@D)/nets.vcd +vcd_start=$$(POWER_CLASSIFIER_START) \
	  +vcd_cycles=$$(POWER_CYCLES) > $$(@D)/sim.log 2>&1 || { tail -n 20 $$(@D)/sim.log; exit 1; }
	$$(PYTHON) $$(CLS_MODEL) build/classifier/power-$$*/scenario.txt $$(@D)/trace.txt > $$(@D)/model.log 2>&1 \
	  || { tail -n 20 $$(@D)/model.log; exit 1; }
	@tail -n 3 $$(@D)/model.log
	$$(PYTHON) dv/power/vcd_pins.py $$(@D)/nets.vcd $$(@D)/netlist.v $$@.part --top bae_classifier \
	  --scope bae_classifier_netlist_tb/dut
	rm $$(@D)/nets.vcd
	mv $$@.part $$@

build/classifier/power-%/$(1)/power.txt: build/classifier/power-%/$(1)/activity.vcd \
    build/classifier/power-%/$(1)/bae_classifier_netlist_access.svh syn/power.tcl
	set -o pipefail; BAE_TOP=bae_classifier BAE_BUILD=classifier-$$* BAE_NETLIST_LABEL="$(POWER_LABEL_$(1))" \
	  BAE_LIBERTY=$$(POWER_LIBERTY) BAE_NETLIST=$$(@D)/netlist.v BAE_UNITS=$$(@D)/units.txt \
	  BAE_POWER_TARGET_MW=$$(POWER_CLASSIFIER_TARGET_$$*) BAE_ACTIVITY=$$< \
	  BAE_VCD_SCOPE=bae_classifier_netlist_tb/dut sta -no_splash -exit syn/power.tcl 2>&1 | tee $$@.part
	mv $$@.part $$@
endef
$(foreach netlist,$(POWER_NETLISTS),$(eval $(call POWER_CLASSIFIER_NETLIST_RULES,$(netlist))))

.PRECIOUS: build/classifier/netlist-%/netlist.v build/classifier/power-%/scenario.txt build/classifier/power-%/ports.txt \
  $(foreach netlist,$(POWER_NETLISTS),build/classifier/power-%/$(netlist)/netlist.v \
  build/classifier/power-%/$(netlist)/bae_classifier_netlist_access.svh \
  build/classifier/power-%/$(netlist)/bae_classifier_netlist_tb.vvp build/classifier/power-%/$(netlist)/activity.vcd)
