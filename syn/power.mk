# Power at the typical corner with switching activity from 1,000 frames of shower traffic
POWER_BUILDS ?= small large
POWER_LIBERTY = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib
POWER_CASE := power_shower
POWER_PERIOD := 15.625

# Targets of the requirements, in mW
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

.PHONY: power $(addprefix power-,$(POWER_BUILDS))

# Both builds run even when the first misses its target
power:
	@failed=0; \
	for build in $(POWER_BUILDS); do $(MAKE) --no-print-directory power-$$build || failed=1; done; \
	test $$failed -eq 0

# The report of a build holds both netlists
define POWER_BUILD_RULE
power-$(1): $(foreach netlist,$(POWER_NETLISTS),build/power-$(1)/$(netlist)/power.txt)
	@cat $$^ > build/power-$(1)/power.txt
	@grep -h "^power " $$^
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
    dv/netlist/bae_netlist_tb.sv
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
	  BAE_ACTIVITY=$$< BAE_VCD_SCOPE=bae_netlist_tb/dut sta -no_splash -exit syn/power.tcl 2>&1 | tee $$@.part
	mv $$@.part $$@
endef
$(foreach netlist,$(POWER_NETLISTS),$(eval $(call POWER_NETLIST_RULES,$(netlist))))

.PRECIOUS: build/power-%/scenario.txt $(foreach netlist,$(POWER_NETLISTS),build/power-%/$(netlist)/netlist.v \
  build/power-%/$(netlist)/bae_netlist_access.svh build/power-%/$(netlist)/bae_netlist_tb.vvp \
  build/power-%/$(netlist)/activity.vcd)
