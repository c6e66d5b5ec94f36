# ============================================================================
# tests.mk : unit and top-level test targets
# ============================================================================

MODEL_DPI    := $(MODEL_SRC)
DET_SEEDS    := 1 2 3
LDPC_SEEDS   := 1 2

# ============================================================================
# Detector unit
# ============================================================================

# Verilator build per build flavour, run on fixed seeds
$(BUILD)/det-%/vlt/Vazr_detector_tb: $(MODEL_DPI) $(MODEL_HDR) $(shell cat dv/unit/det/azr_detector_tb.f)
	mkdir -p $(dir $@)
	verilator $(VLT_FLAGS) $(VLT_WAIVERS) -Wno-UNUSEDPARAM $(if $(filter small,$*),+define+AZR_SMALL) \
	  -f dv/unit/det/azr_detector_tb.f --top-module azr_detector_tb --Mdir $(dir $@) \
	  $(abspath $(MODEL_DPI)) > $(dir $@)/build.log 2>&1 || { tail -n 40 $(dir $@)/build.log; exit 1; }

test-det-vlt-%: $(BUILD)/det-%/vlt/Vazr_detector_tb
	for seed in $(DET_SEEDS); do $< +seed=$$seed +verilator+seed+$$seed | tail -n 3; done

test-det-sim-%:
	mkdir -p $(BUILD)/det-$*/sim
	for seed in $(DET_SEEDS); do \
	  $(SIM_RUN) $(if $(filter small,$*),+define+AZR_SMALL) -f dv/unit/det/azr_detector_tb.f \
	    $(MODEL_DPI) $(SIM_TOP) azr_detector_tb $(SIM_SEED) $$seed +seed=$$seed \
	    > $(BUILD)/det-$*/sim/seed$$seed.log 2>&1 || { tail -n 40 $(BUILD)/det-$*/sim/seed$$seed.log; exit 1; }; \
	  tail -n 2 $(BUILD)/det-$*/sim/seed$$seed.log; \
	done

test-det: $(foreach b,$(BUILDS),test-det-vlt-$(b) test-det-sim-$(b))

test-units: test-det

test-top:
	@echo "top tests not wired yet"; exit 1
