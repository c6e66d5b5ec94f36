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
	for seed in $(DET_SEEDS); do $< +seed=$$seed +verilator+seed+$$seed | grep -E "PASS|FAIL|Error" | tail -n 3; done

test-det-sim-%:
	mkdir -p $(BUILD)/det-$*/sim
	for seed in $(DET_SEEDS); do \
	  $(SIM_RUN) $(if $(filter small,$*),+define+AZR_SMALL) -f dv/unit/det/azr_detector_tb.f \
	    $(MODEL_DPI) $(SIM_TOP) azr_detector_tb $(SIM_SEED) $$seed +seed=$$seed \
	    > $(BUILD)/det-$*/sim/seed$$seed.log 2>&1 || { tail -n 40 $(BUILD)/det-$*/sim/seed$$seed.log; exit 1; }; \
	  tail -n 2 $(BUILD)/det-$*/sim/seed$$seed.log; \
	done

test-det: $(foreach b,$(BUILDS),test-det-vlt-$(b) test-det-sim-$(b))

# ============================================================================
# LDPC unit
# ============================================================================

$(BUILD)/ldpc-%/vlt/Vazr_ldpc_tb: $(MODEL_DPI) $(MODEL_HDR) $(shell cat dv/unit/ldpc/azr_ldpc_tb.f)
	mkdir -p $(dir $@)
	verilator $(VLT_FLAGS) $(VLT_WAIVERS) -Wno-UNUSEDPARAM $(if $(filter small,$*),+define+AZR_SMALL) \
	  -f dv/unit/ldpc/azr_ldpc_tb.f --top-module azr_ldpc_tb --Mdir $(dir $@) \
	  $(abspath $(MODEL_DPI)) > $(dir $@)/build.log 2>&1 || { tail -n 40 $(dir $@)/build.log; exit 1; }

test-ldpc-vlt-%: $(BUILD)/ldpc-%/vlt/Vazr_ldpc_tb
	for seed in $(LDPC_SEEDS); do $< +seed=$$seed | grep -E "PASS|FAIL|Error" | tail -n 3; done

test-ldpc-sim-%:
	mkdir -p $(BUILD)/ldpc-$*/sim
	for seed in $(LDPC_SEEDS); do \
	  $(SIM_RUN) $(if $(filter small,$*),+define+AZR_SMALL) -f dv/unit/ldpc/azr_ldpc_tb.f \
	    $(MODEL_DPI) $(SIM_TOP) azr_ldpc_tb $(SIM_SEED) $$seed +seed=$$seed \
	    > $(BUILD)/ldpc-$*/sim/seed$$seed.log 2>&1 || { tail -n 40 $(BUILD)/ldpc-$*/sim/seed$$seed.log; exit 1; }; \
	  grep -E "PASS|FAIL" $(BUILD)/ldpc-$*/sim/seed$$seed.log | tail -n 2; \
	done

test-ldpc: $(foreach b,$(BUILDS),test-ldpc-vlt-$(b) test-ldpc-sim-$(b))

test-units: test-det test-ldpc

# ============================================================================
# Outer decoder
# ============================================================================

PYTHON_GALOIS ?= $(BUILD)/pyenv/bin/python

$(BUILD)/model/azr_outer_test: dv/model/azr_outer_test.cpp $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(dir $@)
	g++ $(CXXFLAGS) -o $@ dv/model/azr_outer_test.cpp $(MODEL_SRC)

test-outer: $(BUILD)/model/azr_outer_test
	$<

# The galois package comes from the virtual environment that .ci/run sets up
test-bch-py: $(BUILD)/model/azr_outer_test
	$(PYTHON_GALOIS) -c "import galois" \
	  || { echo "galois not importable by $(PYTHON_GALOIS), set it up as .ci/run does"; exit 1; }
	$< --vectors $(BUILD)/model/azr_bch_vectors.txt
	$(PYTHON_GALOIS) dv/model/azr_bch_check.py $(BUILD)/model/azr_bch_vectors.txt

test: test-outer test-bch-py

# ============================================================================
# Top level
# ============================================================================

TOP_CASES_large := smoke random reset_mid truncation outer
TOP_CASES_small := small_smoke small_random
TOP_SRC         := $(shell cat rtl/azr_large.f dv/tb/azr_tb.f)

$(BUILD)/top-%/vlt/azr_tb: $(MODEL_DPI) $(MODEL_HDR) $(TOP_SRC)
	mkdir -p $(dir $@)
	verilator $(VLT_FLAGS) $(VLT_WAIVERS) -Wno-UNUSEDPARAM -f rtl/azr_$*.f -f dv/tb/azr_tb.f \
	  --top-module azr_tb --Mdir $(dir $@) -o azr_tb $(abspath $(MODEL_DPI)) \
	  > $(dir $@)/build.log 2>&1 || { tail -n 40 $(dir $@)/build.log; exit 1; }

test-top-vlt-%: $(BUILD)/top-%/vlt/azr_tb
	for case in $(TOP_CASES_$*); do \
	  $< +case=dv/tests/cases/$$case.txt > $(BUILD)/top-$*/vlt/$$case.log 2>&1 \
	    || { tail -n 40 $(BUILD)/top-$*/vlt/$$case.log; exit 1; }; \
	  echo "verilator $$case: $$(grep -E '^(PASS|FAIL)' $(BUILD)/top-$*/vlt/$$case.log)"; \
	done

test-top-sim-%:
	mkdir -p $(BUILD)/top-$*/sim
	for case in $(TOP_CASES_$*); do \
	  $(SIM_RUN) $(if $(filter small,$*),+define+AZR_SMALL) -f rtl/azr_$*.f -f dv/tb/azr_tb.f \
	    $(MODEL_DPI) -I dv/model $(SIM_TOP) azr_tb +case=dv/tests/cases/$$case.txt \
	    > $(BUILD)/top-$*/sim/$$case.log 2>&1 || { tail -n 40 $(BUILD)/top-$*/sim/$$case.log; exit 1; }; \
	  echo "simulator $$case: $$(grep -E '^(PASS|FAIL)' $(BUILD)/top-$*/sim/$$case.log)"; \
	done

# Large build on the macro simulation models of the RAM wrapper
test-top-macros:
	mkdir -p $(BUILD)/top-macros/sim
	$(SIM_RUN) +define+AZR_SYNTH_MACROS -f rtl/azr_large.f dv/ram/*.sv -f dv/tb/azr_tb.f \
	  $(MODEL_DPI) -I dv/model $(SIM_TOP) azr_tb +case=dv/tests/cases/smoke.txt \
	  > $(BUILD)/top-macros/sim/smoke.log 2>&1 || { tail -n 40 $(BUILD)/top-macros/sim/smoke.log; exit 1; }
	echo "simulator macros smoke: $$(grep -E '^(PASS|FAIL)' $(BUILD)/top-macros/sim/smoke.log)"

test-top: $(foreach b,$(BUILDS),test-top-vlt-$(b) test-top-sim-$(b)) test-top-macros

# ============================================================================
# Mutants
# ============================================================================

# The scheduler's share waits for the buffer-full and first-clock reset tests
MUTANT_UNITS ?= buffer detector intake ldpc outer output regs top

mutants:
	python3 scripts/azr_mutant_run.py --units "$(MUTANT_UNITS)" --sim "$(SIM_RUN)" \
	  --elab "$(SIM_ELAB)" --build $(BUILD)/mutants --jobs 4

# ============================================================================
# Performance, outside make test
# ============================================================================

# SFR of the float reference and the fixed-point model over an SNR sweep, on
# two threads with fixed seeds
PERF_SRC     := dv/perf/azr_perf.cpp $(filter-out %/azr_dpi.cpp,$(MODEL_SRC))
PERF_SNR     := 18.6,18.7,18.8,18.9,19.0
PERF_SECTORS := 3000
PERF_ARGS    := snr=$(PERF_SNR) sectors=$(PERF_SECTORS) failures=50 block=32 threads=2 seed=1

$(BUILD)/perf/azr_perf: $(PERF_SRC) $(MODEL_HDR)
	mkdir -p $(dir $@)
	g++ $(CXXFLAGS) -pthread -o $@ $(PERF_SRC)

perf: $(BUILD)/perf/azr_perf
	$< $(PERF_ARGS) | tee $(BUILD)/perf/perf.log

perf-quick: $(BUILD)/perf/azr_perf
	$< snr=18.6,19.2 sectors=4 block=2 threads=2 seed=1 check=0 | tee $(BUILD)/perf/perf-quick.log

# Fixed-point SFR at one SNR for other NORM values and metric scales
PERF_REG_ARGS := snr=18.75 sectors=960 failures=960 block=32 threads=2 seed=5 models=fixed check=0
PERF_REG_SETS := ldpc=0x8886,llr_units=2 ldpc=0x8885,llr_units=2 ldpc=0x8887,llr_units=2 \
                 ldpc=0x8886,llr_units=1.5 ldpc=0x8886,llr_units=3 ldpc=0x8886,llr_units=4

perf-registers: $(BUILD)/perf/azr_perf
	for set in $(PERF_REG_SETS); do \
	  echo "$$set: $$($< $(PERF_REG_ARGS) $${set/,/ } | grep -E '^ *[0-9]')"; \
	done | tee $(BUILD)/perf/perf-registers.log
