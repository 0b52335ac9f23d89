# Mutant runs: every row of dv/mutants/mutants.tsv whose unit is listed in MUTANT_UNITS
MUTANT_UNITS ?= bae_lane_rx bae_input_capture bae_sequencer bae_weight_store bae_fcmd_decoder \
  bae_i2c_bus bae_i2c_regs bae_conv_layer bae_dense_layer bae_mac_array bae_framer
MUTANT_JOBS ?= 4

.PHONY: mutants

MUTANT_ROWS = grep -v '^\#' dv/mutants/mutants.tsv | awk -F'\t' 'NR > 1' | \
  awk -F'\t' -v units="$(MUTANT_UNITS)" 'BEGIN { split(units, list, " "); for (u in list) keep[list[u]] = 1 } keep[$$3]'

# Each test first runs on an unchanged copy; a mutant counts only against a test that passes there
mutants:
	@mkdir -p $(BUILD_DIR)/mutants
	@$(MUTANT_ROWS) | cut -f 7 | sort -u | xargs -P $(MUTANT_JOBS) -I {} dv/mutants/run.sh base {} \
	  | tee $(BUILD_DIR)/mutants/base.txt
	@$(MUTANT_ROWS) | cut -f 1 | xargs -P $(MUTANT_JOBS) -n 1 dv/mutants/run.sh | sort -n \
	  | tee $(BUILD_DIR)/mutants/results.txt
	@python3 dv/mutants/summary.py $(BUILD_DIR)/mutants/base.txt $(BUILD_DIR)/mutants/results.txt
