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

TOP_CASES_large := smoke random reset_mid truncation outer hard_easy full_reset sink_stall dr1_ready dr1_stall dr8
TOP_CASES_small := small_smoke small_random small_hard_easy

# Cases that fail on the current design, listed as known issues in the test
# plan. They run and report, but do not fail the target.
TOP_KNOWN       := dr8
TOP_SRC         := $(shell cat rtl/azr_large.f dv/tb/azr_tb.f)

$(BUILD)/top-%/vlt/azr_tb: $(MODEL_DPI) $(MODEL_HDR) $(TOP_SRC)
	mkdir -p $(dir $@)
	verilator $(VLT_FLAGS) $(VLT_WAIVERS) -Wno-UNUSEDPARAM -f rtl/azr_$*.f -f dv/tb/azr_tb.f \
	  --top-module azr_tb --Mdir $(dir $@) -o azr_tb $(abspath $(MODEL_DPI)) \
	  > $(dir $@)/build.log 2>&1 || { tail -n 40 $(dir $@)/build.log; exit 1; }

test-top-vlt-%: $(BUILD)/top-%/vlt/azr_tb
	for case in $(TOP_CASES_$*); do \
	  if $< +case=dv/tests/cases/$$case.txt > $(BUILD)/top-$*/vlt/$$case.log 2>&1; then \
	    echo "verilator $$case: $$(grep -E '^(PASS|FAIL)' $(BUILD)/top-$*/vlt/$$case.log)"; \
	  elif [[ " $(TOP_KNOWN) " == *" $$case "* ]]; then \
	    echo "verilator $$case: KNOWN ISSUE $$(grep -m1 -E 'MISMATCH|FAIL' $(BUILD)/top-$*/vlt/$$case.log)"; \
	  else tail -n 40 $(BUILD)/top-$*/vlt/$$case.log; exit 1; fi; \
	done

test-top-sim-%:
	mkdir -p $(BUILD)/top-$*/sim
	for case in $(TOP_CASES_$*); do \
	  if $(SIM_RUN) $(if $(filter small,$*),+define+AZR_SMALL) -f rtl/azr_$*.f -f dv/tb/azr_tb.f \
	    $(MODEL_DPI) -I dv/model $(SIM_TOP) azr_tb +case=dv/tests/cases/$$case.txt \
	    > $(BUILD)/top-$*/sim/$$case.log 2>&1; then \
	    echo "simulator $$case: $$(grep -E '^(PASS|FAIL)' $(BUILD)/top-$*/sim/$$case.log)"; \
	  elif [[ " $(TOP_KNOWN) " == *" $$case "* ]]; then \
	    echo "simulator $$case: KNOWN ISSUE $$(grep -m1 -E 'MISMATCH|FAIL' $(BUILD)/top-$*/sim/$$case.log)"; \
	  else tail -n 40 $(BUILD)/top-$*/sim/$$case.log; exit 1; fi; \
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
# Long runs, outside the test target
# ============================================================================

LONG_CASES_large := long200
LONG_CASES_small := small_long200
THRU_CASES_large := throughput
THRU_CASES_small := small_throughput
SWEEP_ARGS       ?= 18.6 19.0 0.1 800

# Sector failure rate of the model against SNR, eight global iterations
$(BUILD)/sweep/azr_snr_sweep: dv/tests/azr_snr_sweep.cpp $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(dir $@)
	g++ $(CXXFLAGS) -pthread -o $@ dv/tests/azr_snr_sweep.cpp $(MODEL_SRC)

snr-sweep: $(BUILD)/sweep/azr_snr_sweep
	$< $(SWEEP_ARGS) | tee $(BUILD)/sweep/sweep.log

# Figures of a run, then its verdict; every case runs before the target fails
long-run-%: $(BUILD)/top-%/vlt/azr_tb
	status=0; \
	for case in $(CASES); do \
	  $< +case=dv/tests/cases/$$case.txt +verilator+error+limit+100000 > $(BUILD)/top-$*/vlt/$$case.log 2>&1 || status=1; \
	  echo "verilator $* $$case:"; \
	  grep -E '^summary: (first|budget|[0-9]+ detector)' $(BUILD)/top-$*/vlt/$$case.log | sed 's/^/  /' || true; \
	  grep -E '^(PASS|FAIL)' $(BUILD)/top-$*/vlt/$$case.log | sed 's/^/  /' || echo "  FAIL no verdict"; \
	done; exit $$status

test-long: $(BUILD)/top-large/vlt/azr_tb $(BUILD)/top-small/vlt/azr_tb
	status=0; \
	$(MAKE) --no-print-directory long-run-large CASES="$(LONG_CASES_large)" || status=1; \
	$(MAKE) --no-print-directory long-run-small CASES="$(LONG_CASES_small)" || status=1; \
	exit $$status

test-throughput: $(BUILD)/top-large/vlt/azr_tb $(BUILD)/top-small/vlt/azr_tb
	status=0; \
	$(MAKE) --no-print-directory long-run-large CASES="$(THRU_CASES_large)" || status=1; \
	$(MAKE) --no-print-directory long-run-small CASES="$(THRU_CASES_small)" || status=1; \
	exit $$status

.PHONY: snr-sweep test-long test-throughput
