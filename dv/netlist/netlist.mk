# Gate-level runs on the netlists of make synth
PYTHON ?= python3
VERILATOR ?= verilator
YOSYS ?= yosys
IVERILOG ?= iverilog
VVP ?= vvp

NETLIST_BUILDS ?= small
NETLIST_X_BUILDS ?= small
NETLIST_JOBS ?= 3
NETLIST_LIBERTY = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib
NETLIST_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
NETLIST_UPSET_CASE := upset_injection
NETLIST_X_CASE := netlist_x_start

# Another netlist can be named with NETLIST_small=... or NETLIST_large=...
NETLIST_small ?= $(BUILD_DIR)/synth-small/results/ihp-sg13g2/bae_small/base/1_2_yosys.v
NETLIST_large ?= $(BUILD_DIR)/synth-large/results/ihp-sg13g2/bae_large/base/1_2_yosys.v

# Cells of the Verilator bench. flat has Yosys flatten the netlist with the
# Liberty cells, which takes more than 10 GB for the large build. cells keeps
# the netlist's hierarchy and reads the Liberty cells as modules. Its bench
# is compiled at -O0, because its C++ is large.
NETLIST_CELL_MODEL_small ?= flat
NETLIST_CELL_MODEL_large ?= cells
netlist_cells = $(NETLIST_CELL_MODEL_$(1))
netlist_bench_files = $(if $(filter cells,$(call netlist_cells,$(1))),build/netlist-$(1)/netlist_lines.v \
  build/netlist-$(1)/cells.v dv/netlist/sg13g2_lgcp_1.v,build/netlist-$(1)/flat.v)

# The bench of make test-top, with the netlist's own backdoor. The cover
# modules bind to RTL internals that the netlist does not have, so they stay
# out.
NETLIST_TB_SOURCES = $(filter-out dv/tb/bae_store_backdoor.sv dv/tb/bae_cover.sv dv/tb/bae_i2c_cover.sv,$(TB_SOURCES)) \
  dv/netlist/bae_store_backdoor.sv
NETLIST_TB_FLAGS = $(filter-out $(SIM_COVERAGE_FLAGS),$(TB_FLAGS)) -j $(NETLIST_JOBS) -Wno-MULTIDRIVEN
NETLIST_TB_FLAGS_cells = -CFLAGS -O0

# Simulator of the upset case. Verilator does not get through the large
# netlist, so that build replays the ports and flips of the case's RTL run
# (make test-top) on the netlist in Icarus, on the PDK's cell models.
NETLIST_UPSET_SIMULATOR_small ?= verilator
NETLIST_UPSET_SIMULATOR_large ?= icarus
netlist_upset_result = build/netlist-$(1)/$(if $(filter icarus,$(NETLIST_UPSET_SIMULATOR_$(1))),icarus/)$(NETLIST_UPSET_CASE)/result

.PHONY: netlist-test netlist-upset netlist-x

netlist-test: netlist-upset netlist-x

netlist-upset: $(foreach build,$(NETLIST_BUILDS),$(call netlist_upset_result,$(build)))
	@$(call netlist_summary,$^)

netlist-x: $(foreach build,$(NETLIST_X_BUILDS),build/netlist-$(build)/$(NETLIST_X_CASE)/result)
	@$(call netlist_summary,$^)

define netlist_summary
passed=0; failed=0; \
for result in $(1); do \
  if [ "$$(cat $$result)" = pass ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
done; \
echo "$$passed passed, $$failed failed"; \
test $$failed -eq 0
endef

.SECONDEXPANSION:

build/netlist-%/netlist.v: $$(NETLIST_$$*)
	@mkdir -p $(@D)
	cp $< $@

%/1_2_yosys.v:
	@echo "no netlist at $@; run make synth first or name one with NETLIST_<build> or NETLIST_CLASSIFIER_<build>"
	@exit 1

build/netlist-%/flat.v: build/netlist-%/netlist.v dv/netlist/flatten.tcl dv/netlist/sg13g2_lgcp_1.v
	@test -f "$(NETLIST_LIBERTY)" || { echo "no Liberty file; is FLOW_HOME set?"; exit 1; }
	BAE_NETLIST=$< BAE_LIBERTY=$(NETLIST_LIBERTY) BAE_FLAT=$@ $(YOSYS) -q -l $(@D)/flatten.log -c dv/netlist/flatten.tcl

# Verilator's preprocessor takes at most 40,000 tokens on a line, and the
# large netlist connects whole weight banks on one line, so long lines are
# broken after every comma
build/netlist-%/netlist_lines.v: build/netlist-%/netlist.v
	awk 'length($$0) > 10000 { gsub(/ , /, " ,\n") } { print }' $< > $@

build/netlist-%/cells.v: dv/netlist/cells.tcl
	@mkdir -p $(@D)
	@test -f "$(NETLIST_LIBERTY)" || { echo "no Liberty file; is FLOW_HOME set?"; exit 1; }
	BAE_LIBERTY=$(NETLIST_LIBERTY) BAE_CELLS=$@ $(YOSYS) -q -l $(@D)/cells.log -c dv/netlist/cells.tcl

# Copy list, checked against the RTL's
build/netlist-%/bae_upset_targets.svh: build/netlist-%/netlist.v $$(filter %/flat.v,$$(call netlist_bench_files,$$*)) \
    dv/netlist/bae_netlist.py dv/tb/bae_upset_targets.py rtl/bae_%.f $(wildcard rtl/*.sv)
	set -o pipefail; $(PYTHON) dv/netlist/bae_netlist.py $< --build $* --file-list rtl/bae_$*.f \
	  --verilator $(VERILATOR) $(if $(filter cells,$(call netlist_cells,$*)),--hierarchical,--flat $(@D)/flat.v) \
	  --targets $@ | tee $(@D)/copies.txt

build/netlist-%/bae_netlist_access.svh: build/netlist-%/netlist.v dv/netlist/bae_netlist.py dv/tb/bae_upset_targets.py \
    rtl/bae_%.f $(wildcard rtl/*.sv)
	$(PYTHON) dv/netlist/bae_netlist.py $< --build $* --file-list rtl/bae_$*.f --verilator $(VERILATOR) --icarus $@

# Verilator bench on the netlist
build/netlist-%/tb/bae_tb: $$(call netlist_bench_files,$$*) build/netlist-%/bae_upset_targets.svh \
    $(NETLIST_TB_SOURCES) $(TB_INCLUDES) rtl/bae_pkg.sv
	@mkdir -p $(@D)
	@echo "verilate netlist $* ($(call netlist_cells,$*))"
	@$(VERILATOR) $(NETLIST_TB_FLAGS) $(NETLIST_TB_FLAGS_$(call netlist_cells,$*)) \
	  $(shell grep -E '^\+(define|incdir)' rtl/bae_$*.f) rtl/bae_pkg.sv $(call netlist_bench_files,$*) \
	  +incdir+build/netlist-$* $(NETLIST_TB_SOURCES) -Mdir $(@D) -o bae_tb > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

# Upset case on the netlist, run as make test-top runs it
build/netlist-%/$(NETLIST_UPSET_CASE)/result: build/netlist-%/tb/bae_tb dv/tests/cases/$(NETLIST_UPSET_CASE).py FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/scenario.txt $(@D)/trace.txt $(@D)/upsets.txt
	@seed=$$(printf '%s' "$*/$(NETLIST_UPSET_CASE)" | cksum | cut -d ' ' -f 1); \
	start=$$(date +%s); \
	if $(PYTHON) dv/model/scenario.py dv/tests/cases/$(NETLIST_UPSET_CASE).py $* $(@D)/scenario.txt \
	     > $(@D)/scenario.log 2>&1 \
	  && build/netlist-$*/tb/bae_tb +scenario=$(@D)/scenario.txt +trace=$(@D)/trace.txt \
	     +upset_log=$(@D)/upsets.txt $(TOP_PLUSARGS_$(NETLIST_UPSET_CASE)) \
	     +verilator+rand+reset+2 +verilator+seed+$$((seed % 1000000 + 1)) > $(@D)/sim.log 2>&1 \
	  && $(PYTHON) dv/model/bae_model.py $(@D)/scenario.txt $(@D)/trace.txt --upsets $(@D)/upsets.txt \
	     > $(@D)/model.log 2>&1; \
	then echo pass > $@; echo "pass  netlist $* $(NETLIST_UPSET_CASE) ($$(($$(date +%s) - start)) s)"; \
	else echo fail > $@; echo "FAIL  netlist $* $(NETLIST_UPSET_CASE)  (logs in $(@D))"; fi
	@grep -h "^upset injector\|^link monitor" $(@D)/sim.log || true
	@tail -n 3 $(@D)/model.log || true

# Icarus replay of the case's RTL run, which must pass first
build/netlist-%/icarus/bae_upset_targets.svh: build/netlist-%/netlist.v dv/netlist/bae_netlist.py \
    dv/tb/bae_upset_targets.py rtl/bae_%.f $(wildcard rtl/*.sv)
	@mkdir -p $(@D)
	set -o pipefail; $(PYTHON) dv/netlist/bae_netlist.py $< --build $* --file-list rtl/bae_$*.f \
	  --verilator $(VERILATOR) --icarus-targets $@ | tee $(@D)/copies.txt

build/netlist-%/icarus/bae_netlist_upset_tb.vvp: build/netlist-%/netlist.v build/netlist-%/icarus/bae_upset_targets.svh \
    dv/netlist/bae_netlist_upset_tb.sv dv/netlist/bae_upset_replay.svh
	@test -d "$(NETLIST_CELLS)" || { echo "no cell models; is PDK_ROOT set?"; exit 1; }
	$(IVERILOG) -g2012 -gno-specify -o $@ -s bae_netlist_upset_tb -I $(@D) -I dv/netlist dv/netlist/bae_netlist_upset_tb.sv $< \
	  $(NETLIST_CELLS)/sg13g2_udp.v $(NETLIST_CELLS)/sg13g2_stdcell.v > $(@D)/build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(@D)/build.log | tail -n 40; exit 1; }

build/netlist-%/icarus/$(NETLIST_UPSET_CASE)/result: build/netlist-%/icarus/bae_netlist_upset_tb.vvp \
    build/tests/%/$(NETLIST_UPSET_CASE)/result FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/trace.txt
	@rtl=build/tests/$*/$(NETLIST_UPSET_CASE); start=$$(date +%s); \
	if [ "$$(cat $$rtl/result)" = pass ] \
	  && $(VVP) -n $< +rtl_trace=$$rtl/trace.txt +scenario=$$rtl/scenario.txt +upsets=$$rtl/upsets.txt \
	     +trace=$(@D)/trace.txt > $(@D)/sim.log 2>&1 \
	  && $(PYTHON) dv/model/bae_model.py $$rtl/scenario.txt $(@D)/trace.txt --upsets $$rtl/upsets.txt \
	     > $(@D)/model.log 2>&1; \
	then echo pass > $@; echo "pass  netlist $* $(NETLIST_UPSET_CASE), Icarus ($$(($$(date +%s) - start)) s)"; \
	else echo fail > $@; echo "FAIL  netlist $* $(NETLIST_UPSET_CASE), Icarus  (logs in $(@D))"; fi
	@grep -h "^upset replay\|^bae_netlist_upset_tb" $(@D)/sim.log || true
	@tail -n 3 $(@D)/model.log || true

# Icarus bench on the PDK's cell models, every flop starting at X (output,
# folder of bae_netlist_access.svh, netlist), also used by make power
define netlist_icarus
@mkdir -p $(dir $(1))
@test -d "$(NETLIST_CELLS)" || { echo "no cell models; is PDK_ROOT set?"; exit 1; }
$(IVERILOG) -g2012 -gno-specify -o $(1) -s bae_netlist_tb -I $(2) -I dv/netlist dv/netlist/bae_netlist_tb.sv \
  $(3) $(NETLIST_CELLS)/sg13g2_udp.v $(NETLIST_CELLS)/sg13g2_stdcell.v > $(dir $(1))build.log 2>&1 \
  || { grep -v "sorry: ifnone" $(dir $(1))build.log | tail -n 40; exit 1; }
endef

build/netlist-%/x/bae_netlist_tb.vvp: build/netlist-%/netlist.v build/netlist-%/bae_netlist_access.svh dv/netlist/bae_netlist_tb.sv \
    dv/netlist/bae_netlist_words.svh dv/netlist/bae_netlist_run.svh
	$(call netlist_icarus,$@,build/netlist-$*,$<)

build/netlist-%/$(NETLIST_X_CASE)/result: build/netlist-%/x/bae_netlist_tb.vvp dv/tests/cases/$(NETLIST_X_CASE).py FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/scenario.txt $(@D)/trace.txt
	@start=$$(date +%s); \
	if $(PYTHON) dv/model/scenario.py dv/tests/cases/$(NETLIST_X_CASE).py $* $(@D)/scenario.txt \
	     > $(@D)/scenario.log 2>&1 \
	  && $(VVP) -n $< +scenario=$(@D)/scenario.txt +trace=$(@D)/trace.txt > $(@D)/sim.log 2>&1 \
	  && ! grep -q "^%Error\|^ERROR" $(@D)/sim.log \
	  && $(PYTHON) dv/model/bae_model.py $(@D)/scenario.txt $(@D)/trace.txt > $(@D)/model.log 2>&1; \
	then echo pass > $@; echo "pass  netlist $* $(NETLIST_X_CASE) ($$(($$(date +%s) - start)) s)"; \
	else echo fail > $@; echo "FAIL  netlist $* $(NETLIST_X_CASE)  (logs in $(@D))"; fi
	@grep -h "^bae_netlist_tb" $(@D)/sim.log || true
	@tail -n 3 $(@D)/model.log || true

include dv/netlist/classifier.mk

.PHONY: FORCE
FORCE:

.PRECIOUS: build/netlist-%/netlist.v build/netlist-%/flat.v build/netlist-%/netlist_lines.v build/netlist-%/cells.v \
  build/netlist-%/bae_upset_targets.svh \
  build/netlist-%/bae_netlist_access.svh build/netlist-%/tb/bae_tb build/netlist-%/x/bae_netlist_tb.vvp \
  build/netlist-%/icarus/bae_upset_targets.svh build/netlist-%/icarus/bae_netlist_upset_tb.vvp
