# Layout in the OpenROAD flow, one unit of a build at a time, then the checks

# The small build is the block at reduced size. Its netlist is over 40,000
# cells, so it is laid out unit by unit, and the large build is only
# synthesized and timed (make synth).
PNR_BUILD ?= small
PNR_UNITS ?= bae_weight_store bae_mac_array bae_input_capture bae_i2c_target \
	bae_framer bae_sequencer bae_fcmd_decoder bae_reset_sync
PNR_CORES ?= 4
PNR_CONFIG ?= $(abspath syn/config.mk)
PNR_WORK = $(abspath build/pnr-$(PNR_BUILD)-$(patsubst bae_%,%,$*))
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(PNR_CONFIG) BAE_BUILD=$(PNR_BUILD) BAE_UNIT=bae_$(patsubst bae_%,%,$*) \
	WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)

# The trigger classifier's small build is over 40,000 cells, nearly all of
# them in the tree store, so it is laid out whole with fewer trees, from the
# same config and SDC.
PNR_CLASSIFIER_TREES ?= 4
PNR_BLOCKS = $(PNR_UNITS) bae_classifier

.PHONY: pnr pnr-check pnr-classifier $(addprefix pnr-,$(PNR_UNITS))

# Every unit is laid out even after one fails, so the check lists them all
pnr:
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@status=0; \
	for unit in $(PNR_UNITS) classifier; do \
	  $(MAKE) --no-print-directory pnr-$$unit || { echo "pnr: flow failed on $$unit"; status=1; }; \
	done; \
	python3 syn/pnr_check.py --build $(PNR_BUILD) $(PNR_BLOCKS) || status=1; \
	exit $$status

pnr-check:
	python3 syn/pnr_check.py --build $(PNR_BUILD) $(PNR_BLOCKS)

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	$(PNR_FLOW) finish

pnr-classifier: pnr-%:
	$(PNR_FLOW) BAE_CLASSIFIER_TREES=$(PNR_CLASSIFIER_TREES) finish
