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

# Where the activity comes from: icarus runs the netlist on the PDK's cell
# models and dumps every pin, verilator runs the flattened netlist and
# writes SAIF, rtl runs the RTL and annotates registers, clock gates, named
# nets and ports only. The large build's Icarus run takes about two hours,
# but the rtl source overestimates the data power, so both builds take icarus.
POWER_SOURCE_small ?= icarus
POWER_SOURCE_large ?= icarus

.PHONY: power $(addprefix power-,$(POWER_BUILDS))

# Both builds run even when the first misses its target
power:
	@failed=0; \
	for build in $(POWER_BUILDS); do $(MAKE) --no-print-directory power-$$build || failed=1; done; \
	test $$failed -eq 0

$(foreach build,$(POWER_BUILDS),$(eval power-$(build): build/power-$(build)/power_$(POWER_SOURCE_$(build)).txt))

# Unit of every cell
build/netlist-%/units.txt: build/netlist-%/netlist.v dv/netlist/bae_netlist.py
	$(PYTHON) dv/netlist/bae_netlist.py $< --build $* --file-list rtl/bae_$*.f --verilator $(VERILATOR) --units $@

build/power-%/scenario.txt: dv/tests/cases/$(POWER_CASE).py dv/model/scenario.py
	@mkdir -p $(@D)
	$(PYTHON) dv/model/scenario.py $< $* $@

# Icarus: the run is checked against the model as well
build/power-%/activity.vcd: build/netlist-%/x/bae_netlist_tb.vvp build/power-%/scenario.txt
	$(VVP) -n $< +scenario=$(@D)/scenario.txt +trace=$(@D)/trace.txt +vcd=$@.part \
	  +vcd_start=$(POWER_START) +vcd_cycles=$(POWER_CYCLES) > $(@D)/sim.log 2>&1 \
	  || { tail -n 20 $(@D)/sim.log; exit 1; }
	$(PYTHON) dv/model/bae_model.py $(@D)/scenario.txt $(@D)/trace.txt > $(@D)/model.log 2>&1 \
	  || { tail -n 20 $(@D)/model.log; exit 1; }
	mv $@.part $@

# Verilator, on the netlist bench of make netlist-upset
build/power-%/netlist.saif: build/netlist-%/tb/bae_tb build/power-%/scenario.txt
	$< +scenario=$(@D)/scenario.txt +trace=$(@D)/netlist_trace.txt +activity=$@.part \
	  +activity_start=$(POWER_START) +activity_cycles=$(POWER_CYCLES) +verilator+rand+reset+2 \
	  > $(@D)/netlist_sim.log 2>&1 || { tail -n 20 $(@D)/netlist_sim.log; exit 1; }
	grep -q "^power window" $(@D)/netlist_sim.log || { echo "the run ended before the activity window"; exit 1; }
	mv $@.part $@

build/power-%/netlist_pins.txt: build/power-%/netlist.saif build/netlist-%/netlist.v dv/power/saif_activity.py
	$(PYTHON) dv/power/saif_activity.py $< $@ --netlist build/netlist-$*/netlist.v \
	  --cycles $(POWER_CYCLES) --period $(POWER_PERIOD)

# RTL, on the bench of make test-top
build/power-%/rtl/bae_tb: rtl/bae_%.f $(wildcard rtl/*.sv rtl/*.svh) $(TB_SOURCES) dv/power/bae_power_window.sv
	@mkdir -p $(@D)
	$(PYTHON) dv/tb/bae_upset_targets.py --verilator $(VERILATOR) rtl/bae_$*.f $(@D)/bae_upset_targets.svh
	$(VERILATOR) $(NETLIST_TB_FLAGS) --trace-saif --trace-underscore -f rtl/bae_$*.f \
	  +incdir+$(@D) $(TB_SOURCES) dv/power/bae_power_window.sv -Mdir $(@D) -o bae_tb > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

build/power-%/rtl.saif: build/power-%/rtl/bae_tb build/power-%/scenario.txt
	$< +scenario=$(@D)/scenario.txt +trace=$(@D)/rtl_trace.txt +activity=$@.part \
	  +activity_start=$(POWER_START) +activity_cycles=$(POWER_CYCLES) +verilator+rand+reset+2 \
	  > $(@D)/rtl_sim.log 2>&1 || { tail -n 20 $(@D)/rtl_sim.log; exit 1; }
	grep -q "^power window" $(@D)/rtl_sim.log || { echo "the run ended before the activity window"; exit 1; }
	mv $@.part $@

build/power-%/rtl_signals.txt: build/power-%/rtl.saif dv/power/saif_activity.py
	$(PYTHON) dv/power/saif_activity.py $< $@ --cycles $(POWER_CYCLES) --period $(POWER_PERIOD)

# OpenSTA
POWER_STA = BAE_BUILD=$* BAE_LIBERTY=$(POWER_LIBERTY) BAE_NETLIST=build/netlist-$*/netlist.v \
  BAE_UNITS=build/netlist-$*/units.txt BAE_POWER_TARGET_MW=$(POWER_TARGET_$*)

build/power-%/power_icarus.txt: build/power-%/activity.vcd build/netlist-%/units.txt syn/power.tcl FORCE
	set -o pipefail; $(POWER_STA) BAE_ACTIVITY_KIND=vcd BAE_ACTIVITY=$< BAE_VCD_SCOPE=bae_netlist_tb/dut \
	  sta -no_splash -exit syn/power.tcl 2>&1 | tee $@

build/power-%/power_verilator.txt: build/power-%/netlist_pins.txt build/netlist-%/units.txt syn/power.tcl FORCE
	set -o pipefail; $(POWER_STA) BAE_ACTIVITY_KIND=pins BAE_ACTIVITY=$< \
	  sta -no_splash -exit syn/power.tcl 2>&1 | tee $@

build/power-%/power_rtl.txt: build/power-%/rtl_signals.txt build/netlist-%/units.txt syn/power.tcl FORCE
	set -o pipefail; $(POWER_STA) BAE_ACTIVITY_KIND=rtl BAE_ACTIVITY=$< \
	  sta -no_splash -exit syn/power.tcl 2>&1 | tee $@

.PRECIOUS: build/power-%/activity.vcd build/power-%/netlist.saif build/power-%/rtl.saif \
  build/power-%/rtl/bae_tb build/power-%/scenario.txt build/netlist-%/units.txt \
  build/power-%/netlist_pins.txt build/power-%/rtl_signals.txt
