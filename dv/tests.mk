# ============================================================================
# tests.mk : unit and top-level test targets
# ============================================================================

MODEL_DPI    := $(MODEL_SRC)
DET_SEEDS    := 1 2 3
LDPC_SEEDS   := 1 2
OUTER_SEEDS  := 1 2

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

# ============================================================================
# Outer decoder unit
# ============================================================================

OUTER_UNIT_SRC := $(shell cat dv/unit/outer/azr_outer_tb.f) dv/unit/outer/azr_outer_dpi.cpp

$(BUILD)/outer-unit/vlt/Vazr_outer_tb: $(MODEL_DPI) $(MODEL_HDR) $(OUTER_UNIT_SRC)
	mkdir -p $(dir $@)
	verilator $(VLT_FLAGS) $(VLT_WAIVERS) -Wno-UNUSEDPARAM -f dv/unit/outer/azr_outer_tb.f \
	  --top-module azr_outer_tb --Mdir $(dir $@) $(abspath dv/unit/outer/azr_outer_dpi.cpp $(MODEL_DPI)) \
	  > $(dir $@)/build.log 2>&1 || { tail -n 40 $(dir $@)/build.log; exit 1; }

test-outer-unit-vlt: $(BUILD)/outer-unit/vlt/Vazr_outer_tb
	for seed in $(OUTER_SEEDS); do \
	  $< +seed=$$seed +verilator+seed+$$seed > $(dir $<)/seed$$seed.log 2>&1 \
	    || { tail -n 40 $(dir $<)/seed$$seed.log; exit 1; }; \
	  grep -E "PASS|FAIL" $(dir $<)/seed$$seed.log | tail -n 1 | sed 's/^/verilator /'; \
	done

test-outer-unit-sim:
	mkdir -p $(BUILD)/outer-unit/sim
	for seed in $(OUTER_SEEDS); do \
	  $(SIM_RUN) -f dv/unit/outer/azr_outer_tb.f dv/unit/outer/azr_outer_dpi.cpp $(MODEL_DPI) -I dv/model \
	    $(SIM_TOP) azr_outer_tb $(SIM_SEED) $$seed +seed=$$seed \
	    > $(BUILD)/outer-unit/sim/seed$$seed.log 2>&1 || { tail -n 40 $(BUILD)/outer-unit/sim/seed$$seed.log; exit 1; }; \
	  grep -E "PASS|FAIL" $(BUILD)/outer-unit/sim/seed$$seed.log | tail -n 1 | sed 's/^/simulator /'; \
	done

test-outer-unit: test-outer-unit-vlt test-outer-unit-sim

test-units: test-det test-ldpc test-outer-unit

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

TOP_CASES_large := smoke random reset_mid truncation outer hard_easy full_reset sink_stall dr1_ready dr1_stall dr8 \
                   adapt adapt_trunc adapt_stall asperity_edge erasure512 dropouts regs reset_first reset_idle
TOP_CASES_small := small_smoke small_random small_hard_easy small_adapt

# Cases that fail on the current design, listed as known issues in the test
# plan. They run and report, but do not fail the target.
TOP_KNOWN       :=

TOP_SRC         := $(shell cat rtl/azr_large.f dv/tb/azr_tb.f)

$(BUILD)/top-%/vlt/azr_tb: $(MODEL_DPI) $(MODEL_HDR) $(TOP_SRC)
	mkdir -p $(dir $@)
	verilator $(VLT_FLAGS) $(VLT_WAIVERS) -Wno-UNUSEDPARAM -f rtl/azr_$*.f -f dv/tb/azr_tb.f \
	  --top-module azr_tb --Mdir $(dir $@) -o azr_tb $(abspath $(MODEL_DPI)) \
	  > $(dir $@)/build.log 2>&1 || { tail -n 40 $(dir $@)/build.log; exit 1; }

# Cases run in parallel, a few at a time, each with its own log
CASE_JOBS       ?= 4

test-top-vlt-%: $(BUILD)/top-%/vlt/azr_tb
	scripts/azr_run_cases.sh verilator $(BUILD)/top-$*/vlt $(CASE_JOBS) "$(TOP_KNOWN)" \
	  "$(abspath $<)" $(TOP_CASES_$*)

test-top-sim-%:
	scripts/azr_run_cases.sh simulator $(BUILD)/top-$*/sim $(CASE_JOBS) "$(TOP_KNOWN)" \
	  "$(SIM_RUN) $(if $(filter small,$*),+define+AZR_SMALL) -f rtl/azr_$*.f -f dv/tb/azr_tb.f \
	  $(MODEL_DPI) -I dv/model $(SIM_TOP) azr_tb" $(TOP_CASES_$*)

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

MUTANT_UNITS ?= buffer detector intake ldpc outer output regs sched top

# Survivors without a killing test yet, listed as known issues
MUTANT_KNOWN ?= M34 M35 M38

mutants:
	python3 scripts/azr_mutant_run.py --units "$(MUTANT_UNITS)" --sim "$(SIM_RUN)" \
	  --elab "$(SIM_ELAB)" --build $(BUILD)/mutants --jobs 4 --known "$(MUTANT_KNOWN)"

# ============================================================================
# Long runs, outside the test target
# ============================================================================

LONG_CASES_large := long200
LONG_CASES_small := small_long200
THRU_CASES_large := throughput
THRU_CASES_small := small_throughput
SWEEP_ARGS       ?= 14.6 15.0 0.1 800 3 1.75 4 0x89C6

# Sector failure rate of the model against SNR at the operating point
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
	  grep -oE '(PASS|FAIL) seed.*' $(BUILD)/top-$*/vlt/$$case.log | sed 's/^/  /' || echo "  FAIL no verdict"; \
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

# ============================================================================
# Coverage
# ============================================================================

# Line and branch points of the RTL and the testbench cover points, from the
# same Verilator runs as test. The coverage builds are separate from the test
# builds and lighter on optimization, because they are run once.
COV_DIR        := $(BUILD)/coverage
COV_TARGET     := 90
COV_EXCLUSIONS := dv/coverage/azr_cov_exclusions.tsv
COV_VLT_FLAGS  := --binary --timing --assert -Wall -Wno-fatal -j $(JOBS) --build-jobs $(JOBS) \
                  --coverage-line --coverage-user --output-split 3000 --output-split-cfuncs 3000 \
                  -CFLAGS "-O1 -I$(CURDIR)/dv/model"

COV_UNITS      := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/azr_*_tb.f))))
COV_SEEDS_det  := $(DET_SEEDS)
COV_SEEDS_ldpc := $(LDPC_SEEDS)
COV_SEEDS_outer := $(OUTER_SEEDS)
cov_unit_f      = $(wildcard dv/unit/$(1)/azr_*_tb.f)
cov_unit_top    = $(basename $(notdir $(call cov_unit_f,$(1))))

COV_BINS       := $(foreach b,$(BUILDS),$(COV_DIR)/top-$(b)/azr_tb \
                    $(foreach u,$(COV_UNITS),$(COV_DIR)/$(u)-$(b)/unit_tb))

# Top level
$(COV_DIR)/top-%/azr_tb: $(MODEL_DPI) $(MODEL_HDR) $(TOP_SRC)
	mkdir -p $(dir $@)
	verilator $(COV_VLT_FLAGS) $(VLT_WAIVERS) -Wno-UNUSEDPARAM -f rtl/azr_$*.f -f dv/tb/azr_tb.f \
	  --top-module azr_tb --Mdir $(dir $@) -o azr_tb $(abspath $(MODEL_DPI)) \
	  > $(dir $@)/build.log 2>&1 || { tail -n 40 $(dir $@)/build.log; exit 1; }

define COV_TOP_RULES
cov-top-$(1): $(COV_DIR)/top-$(1)/azr_tb
	mkdir -p $(COV_DIR)/data
	for case in $(TOP_CASES_$(1)); do \
	  $$< +case=dv/tests/cases/$$$$case.txt +verilator+coverage+file+$(COV_DIR)/data/top-$(1)-$$$$case.dat \
	    > $(COV_DIR)/top-$(1)/$$$$case.log 2>&1 || { tail -n 40 $(COV_DIR)/top-$(1)/$$$$case.log; exit 1; }; \
	  echo "coverage $$$$case: $$$$(grep -E '^(PASS|FAIL)' $(COV_DIR)/top-$(1)/$$$$case.log)"; \
	done
endef
$(foreach b,$(BUILDS),$(eval $(call COV_TOP_RULES,$(b))))

# Units, one build per unit and build flavour
define COV_UNIT_RULES
$(COV_DIR)/$(1)-$(2)/unit_tb: $(MODEL_DPI) $(MODEL_HDR) $$(shell cat $(call cov_unit_f,$(1)))
	mkdir -p $$(dir $$@)
	verilator $(COV_VLT_FLAGS) $(VLT_WAIVERS) -Wno-UNUSEDPARAM $(if $(filter small,$(2)),+define+AZR_SMALL) \
	  -f $(call cov_unit_f,$(1)) --top-module $(call cov_unit_top,$(1)) --Mdir $$(dir $$@) -o unit_tb \
	  $(abspath $(wildcard dv/unit/$(1)/*.cpp) $(MODEL_DPI)) > $$(dir $$@)/build.log 2>&1 \
	  || { tail -n 40 $$(dir $$@)/build.log; exit 1; }

cov-$(1)-$(2): $(COV_DIR)/$(1)-$(2)/unit_tb
	test -n "$(COV_SEEDS_$(1))" || { echo "no seeds for unit $(1)"; exit 1; }
	mkdir -p $(COV_DIR)/data
	for seed in $(COV_SEEDS_$(1)); do \
	  $$< +seed=$$$$seed +verilator+seed+$$$$seed \
	    +verilator+coverage+file+$(COV_DIR)/data/$(1)-$(2)-seed$$$$seed.dat \
	    > $(COV_DIR)/$(1)-$(2)/seed$$$$seed.log 2>&1 || { tail -n 40 $(COV_DIR)/$(1)-$(2)/seed$$$$seed.log; exit 1; }; \
	  echo "coverage $(1) $(2) seed $$$$seed: $$$$(grep -E 'PASS|FAIL' $(COV_DIR)/$(1)-$(2)/seed$$$$seed.log | tail -n 1)"; \
	done
endef
$(foreach u,$(COV_UNITS),$(foreach b,$(BUILDS),$(eval $(call COV_UNIT_RULES,$(u),$(b)))))

COV_RUNS := $(foreach b,$(BUILDS),cov-top-$(b) $(foreach u,$(COV_UNITS),cov-$(u)-$(b)))

cov-builds: $(COV_BINS)

coverage:
	$(MAKE) --no-print-directory -j $(words $(COV_BINS)) cov-builds
	rm -rf $(COV_DIR)/data
	$(MAKE) --no-print-directory -j $(words $(COV_RUNS)) $(COV_RUNS)
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	cat rtl/azr_large.f rtl/azr_small.f > $(COV_DIR)/sources.f
	python3 scripts/azr_cov_report.py $(COV_DIR)/merged.dat --sources $(COV_DIR)/sources.f \
	  --exclusions $(COV_EXCLUSIONS) --target $(COV_TARGET) --report $(COV_DIR)/report.txt

.PHONY: coverage cov-builds $(COV_RUNS)

# ============================================================================
# Formal
# ============================================================================

# Every task of every job must end in PASS. The same properties run as
# concurrent assertions, those of the small units on random stimulus in both
# simulators and those of the scheduler bound into the top-level testbench.
FORMAL_DIR   := $(BUILD)/formal
FORMAL_JOBS  := $(wildcard dv/formal/azr_*.sby)
FORMAL_SEEDS := 1 2 3
FORMAL_CASES := truncation random

formal: formal-prove formal-sim

formal-prove:
	test -n "$(FORMAL_JOBS)" || { echo "no formal jobs"; exit 1; }
	rm -rf $(FORMAL_DIR)/prove
	mkdir -p $(FORMAL_DIR)/prove
	for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  tasks=$$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$$/d;p}' $$job); \
	  test -n "$$tasks" || { echo "$$job: no tasks"; exit 1; }; \
	  sby -f --prefix $(FORMAL_DIR)/prove/$$name $$job > $(FORMAL_DIR)/prove/$$name.log 2>&1 || true; \
	  for task in $$tasks; do \
	    status=$$(cat $(FORMAL_DIR)/prove/$${name}_$$task/status 2>/dev/null | head -n 1 || true); \
	    echo "formal $$name $$task: $${status:-NO STATUS}"; \
	    case "$$status" in PASS*) ;; *) grep -E 'summary|ERROR' $(FORMAL_DIR)/prove/$$name.log | tail -n 20; exit 1;; esac; \
	  done; \
	done

$(FORMAL_DIR)/vlt/azr_formal_tb: $(shell cat dv/formal/azr_formal_tb.f)
	mkdir -p $(dir $@)
	verilator --binary --timing --assert -Wall $(VLT_WAIVERS) -f dv/formal/azr_formal_tb.f \
	  --top-module azr_formal_tb --Mdir $(dir $@) -o azr_formal_tb \
	  > $(dir $@)/build.log 2>&1 || { tail -n 40 $(dir $@)/build.log; exit 1; }

formal-sim: $(FORMAL_DIR)/vlt/azr_formal_tb
	mkdir -p $(FORMAL_DIR)/sim
	for seed in $(FORMAL_SEEDS); do \
	  $< +seed=$$seed > $(FORMAL_DIR)/vlt/seed$$seed.log 2>&1 || { tail -n 20 $(FORMAL_DIR)/vlt/seed$$seed.log; exit 1; }; \
	  echo "verilator formal wrappers: $$(grep -E '^PASS' $(FORMAL_DIR)/vlt/seed$$seed.log)"; \
	  $(SIM_RUN) -f dv/formal/azr_formal_tb.f $(SIM_TOP) azr_formal_tb $(SIM_SEED) $$seed +seed=$$seed \
	    > $(FORMAL_DIR)/sim/seed$$seed.log 2>&1 || { tail -n 20 $(FORMAL_DIR)/sim/seed$$seed.log; exit 1; }; \
	  echo "simulator formal wrappers: $$(grep -E '^PASS' $(FORMAL_DIR)/sim/seed$$seed.log)"; \
	done
	for case in $(FORMAL_CASES); do \
	  $(SIM_RUN) -f rtl/azr_large.f -f dv/tb/azr_tb.f dv/formal/azr_sched_own.sv $(MODEL_DPI) -I dv/model \
	    $(SIM_TOP) azr_tb +case=dv/tests/cases/$$case.txt \
	    > $(FORMAL_DIR)/sim/top-$$case.log 2>&1 || { tail -n 20 $(FORMAL_DIR)/sim/top-$$case.log; exit 1; }; \
	  echo "simulator $$case with the ownership checker: $$(grep -E '^(PASS|FAIL)' $(FORMAL_DIR)/sim/top-$$case.log)"; \
	done

.PHONY: formal formal-prove formal-sim

# ============================================================================
# Performance, outside make test
# ============================================================================

# SFR of the float reference and the fixed-point model over an SNR sweep at
# the operating point, on three threads with fixed seeds
PERF_SRC     := dv/perf/azr_perf.cpp $(filter-out %/azr_dpi.cpp,$(MODEL_SRC))
PERF_POINT   := density=1.75 llr_units=4 ldpc=0x8986
PERF_SNR     := 14.5,14.6,14.7,14.8,14.9
PERF_SECTORS := 960
PERF_ARGS    := snr=$(PERF_SNR) sectors=$(PERF_SECTORS) failures=50 block=32 threads=3 seed=1 $(PERF_POINT)

$(BUILD)/perf/azr_perf: $(PERF_SRC) $(MODEL_HDR)
	mkdir -p $(dir $@)
	g++ $(CXXFLAGS) -pthread -o $@ $(PERF_SRC)

perf: $(BUILD)/perf/azr_perf
	$< $(PERF_ARGS) | tee $(BUILD)/perf/perf.log

perf-quick: $(BUILD)/perf/azr_perf
	$< snr=14.6,15.2 sectors=4 block=2 threads=2 seed=1 check=0 $(PERF_POINT) | tee $(BUILD)/perf/perf-quick.log

# Operating point: each set is one run of the sweep, its keys joined by
# colons. The density runs must bracket an SFR of 1e-2, the register runs
# compare settings at fixed SNRs.
SWEEP_SRC  := dv/perf/azr_sweep.cpp $(filter-out %/azr_dpi.cpp,$(MODEL_SRC))
SWEEP_BASE := block=16 threads=3 seed=11
SWEEP_SETS := \
  density=1.5:snr=13.5,13.6,13.7,13.8:llr_units=3:ldpc=0x8886,0x88c6,0x89c6:sectors=480:failures=24 \
  density=1.75:snr=14.6,14.7,14.8,14.9:llr_units=3:ldpc=0x8886,0x88c6,0x8cc6,0x89c6:sectors=480:failures=24 \
  density=2.0:snr=15.8,15.9,16.0,16.1:llr_units=3:ldpc=0x8886,0x88c6,0x89c6:sectors=480:failures=24 \
  density=2.25:snr=17.2,17.3,17.4,17.5:llr_units=3:ldpc=0x8886,0x88c6,0x89c6:sectors=480:failures=24 \
  density=2.5:snr=18.7,18.8,18.9,19.0:llr_units=3:ldpc=0x8886,0x88c6,0x89c6:sectors=480:failures=24 \
  density=1.75:snr=14.8,14.85,14.9:llr_units=3:ldpc=0x89c6,0x89a6,0x89c5,0x89c7:sectors=384:failures=24:check=0 \
  density=1.75:snr=14.8,14.85,14.9:llr_units=2,4:ldpc=0x89c6:sectors=384:failures=24:check=0 \
  density=1.75:snr=14.7,14.75,14.8,14.85:llr_units=4:ldpc=0x8986,0x89c6,0x8886:sectors=480:failures=24

$(BUILD)/perf/azr_sweep: $(SWEEP_SRC) $(MODEL_HDR)
	mkdir -p $(dir $@)
	g++ $(CXXFLAGS) -pthread -o $@ $(SWEEP_SRC)

perf-sweep: $(BUILD)/perf/azr_sweep
	( status=0; \
	  for set in $(SWEEP_SETS); do \
	    $< $(SWEEP_BASE) $${set//:/ } || status=1; \
	  done; exit $$status ) | tee $(BUILD)/perf/perf-sweep.log

.PHONY: perf perf-quick perf-sweep
