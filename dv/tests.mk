# ============================================================================
# tests.mk : unit and top-level test targets
# ============================================================================

MODEL_DPI    := $(MODEL_SRC)
SIM_MODEL     = $(call SIM_DPI_LIB,$(abspath $(MODEL_SIM_LIB)))
DET_SEEDS    := 1 2 3
LDPC_SEEDS   := 1 2
OUTER_SEEDS  := 1 2
OUTPUT_SEEDS := 1 2 3
COV_DIR      := $(BUILD)/coverage
COV_DATA     := $(COV_DIR)/data

# ============================================================================
# Unit testbenches
# ============================================================================

# One Verilator build per unit and build, then one run per seed in each
# simulator. Arguments: unit, build, testbench top, file list, C++ sources of
# the testbench, seeds, module run from a random state, other arguments.
define UNIT_RULES
$(BUILD)/$(1)-$(2)/vlt/$(3): $(MODEL_VLT_LIB) $(MODEL_HDR) $$(shell cat $(4)) $(5)
	$$(call vlt_build,$$(@D),$(3),$(VLT_FLAGS) $(8) -f $(4) $$(abspath $(5) $(MODEL_VLT_LIB)))

test-$(1)-vlt-$(2): $$(addprefix $(1)-vlt-$(2)-seed,$(6))
test-$(1)-sim-$(2): $$(addprefix $(1)-sim-$(2)-seed,$(6))

$(1)-vlt-$(2)-seed%: $(BUILD)/$(1)-$(2)/vlt/$(3)
	mkdir -p $(COV_DATA)
	rm -f $(COV_DATA)/$(1)-$(2)-seed$$*.dat
	{ time $$< +seed=$$* $$(call VLT_RANDOM,$$*) +verilator+coverage+file+$(COV_DATA)/$(1)-$(2)-seed$$*.dat \
	  > $$(dir $$<)/seed$$*.log 2>&1; } 2> $$(dir $$<)/seed$$*.time || { tail -n 40 $$(dir $$<)/seed$$*.log; exit 1; }
	grep -E '$$(or $$(UNIT_REPORT_$(1)),PASS|FAIL)' $$(dir $$<)/seed$$*.log | tail -n 8 | sed 's/^/verilator $(1) $(2) seed $$*: /'
	echo "verilator $(1) $(2) seed $$*: $$$$($$(TIMES) $$(dir $$<)/seed$$*.time)"

$(1)-sim-$(2)-seed%: $(if $(5),,$(MODEL_SIM_LIB).so)
	mkdir -p $(BUILD)/$(1)-$(2)/sim
	{ time $(SIM_RUN) $(8) -f $(4) $(if $(5),$(5) $(MODEL_DPI),$$(SIM_MODEL)) -I dv/model $(SIM_TOP) $(3) $(SIM_SEED) $$* \
	  $$(call SIM_RANDOM,$$*,$(7)) +seed=$$* > $(BUILD)/$(1)-$(2)/sim/seed$$*.log 2>&1; } \
	  2> $(BUILD)/$(1)-$(2)/sim/seed$$*.time || { tail -n 40 $(BUILD)/$(1)-$(2)/sim/seed$$*.log; exit 1; }
	grep -E '$$(or $$(UNIT_REPORT_$(1)),PASS|FAIL)' $(BUILD)/$(1)-$(2)/sim/seed$$*.log | tail -n 8 \
	  | sed 's/^/simulator $(1) $(2) seed $$*: /'
	echo "simulator $(1) $(2) seed $$*: $$$$($$(TIMES) $(BUILD)/$(1)-$(2)/sim/seed$$*.time)"

.PHONY: test-$(1)-vlt-$(2) test-$(1)-sim-$(2)
UNIT_VLT_RUNS += $$(addprefix $(1)-vlt-$(2)-seed,$(6))
UNIT_COV_DATA += $$(foreach s,$(6),$(COV_DATA)/$(1)-$(2)-seed$$(s).dat)
endef

# Each LDPC run prints its run boundary and iteration clocks
UNIT_REPORT_ldpc := PASS|FAIL|clocks|merged
UNIT_REPORT_pmem := PASS|FAIL|merged

small_define = $(if $(filter small,$(1)),+define+AZR_SMALL)

$(foreach b,$(BUILDS),$(eval $(call UNIT_RULES,det,$(b),azr_detector_tb,dv/unit/det/azr_detector_tb.f,,\
  $(DET_SEEDS),azr_detector,$(call small_define,$(b)))))
$(foreach b,$(BUILDS),$(eval $(call UNIT_RULES,ldpc,$(b),azr_ldpc_tb,dv/unit/ldpc/azr_ldpc_tb.f,,\
  $(LDPC_SEEDS),azr_ldpc,$(call small_define,$(b)))))
$(foreach b,$(BUILDS),$(eval $(call UNIT_RULES,pmem,$(b),azr_ldpc_pmem_tb,dv/unit/ldpc/azr_ldpc_pmem_tb.f,,\
  $(LDPC_SEEDS),azr_ldpc_pmem,$(call small_define,$(b)))))
$(eval $(call UNIT_RULES,output,unit,azr_output_tb,dv/unit/output/azr_output_tb.f,,\
  $(OUTPUT_SEEDS),azr_output,))
$(eval $(call UNIT_RULES,outer,unit,azr_outer_tb,dv/unit/outer/azr_outer_tb.f,dv/unit/outer/azr_outer_dpi.cpp,\
  $(OUTER_SEEDS),azr_outer,))

test-det: $(foreach b,$(BUILDS),test-det-vlt-$(b) test-det-sim-$(b))
test-ldpc: $(foreach b,$(BUILDS),test-ldpc-vlt-$(b) test-ldpc-sim-$(b) test-pmem-vlt-$(b) test-pmem-sim-$(b))
test-outer-unit: test-outer-vlt-unit test-outer-sim-unit
test-output-unit: test-output-vlt-unit test-output-sim-unit
test-outer-unit-vlt: test-outer-vlt-unit
test-outer-unit-sim: test-outer-sim-unit
test-units: test-det test-ldpc test-outer-unit test-output-unit

.PHONY: test-det test-ldpc test-outer-unit test-output-unit test-outer-unit-vlt test-outer-unit-sim test-units

# ============================================================================
# Outer decoder
# ============================================================================

PYTHON_GALOIS ?= $(BUILD)/pyenv/bin/python

# Operating point of the check-limit measurement, the sectors that must be
# unconverged after their first global iteration, and the global iterations
# whose unconverged states are measured
OUTER_SNR       ?= 14.79
OUTER_DENSITY   ?= 1.75
OUTER_LLR_UNITS ?= 4
OUTER_LDPC      ?= 0x8986
OUTER_SECTORS   ?= 1000
OUTER_GI        ?= 2
OUTER_THREADS   ?= 2
OUTER_FOREIGN   ?= 1000
OUTER_POINT      = --snr $(OUTER_SNR) --density $(OUTER_DENSITY) --llr-units $(OUTER_LLR_UNITS) \
                   --ldpc $(OUTER_LDPC) --sectors $(OUTER_SECTORS) --threads $(OUTER_THREADS)

$(BUILD)/model/azr_outer_test: dv/model/azr_outer_test.cpp $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(dir $@)
	g++ $(CXXFLAGS) -pthread -o $@ dv/model/azr_outer_test.cpp $(MODEL_SRC)

test-outer: $(BUILD)/model/azr_outer_test
	$< $(OUTER_POINT) --gi $(OUTER_GI)

# Every global iteration up to GI_LIMIT, outside CI for its run time, at the
# operating SNR and just above it, and sectors read with the equalizer and NP
# registers of another channel. Then more sectors of which only the Le_det
# and one-iteration states are taken.
OUTER_LIMIT_SNR ?= $(OUTER_SNR) 14.85
OUTER_EARLY     ?= 4000

test-outer-limit: $(BUILD)/model/azr_outer_test
	status=0; \
	for snr in $(OUTER_LIMIT_SNR); do \
	  $< --limit-only $(OUTER_POINT) --snr $$snr --gi 8 || status=1; \
	  $< --limit-only $(OUTER_POINT) --snr $$snr --gi 8 --foreign 1 --sectors $(OUTER_FOREIGN) || status=1; \
	done; \
	$< --limit-only --early-only $(OUTER_POINT) --sectors $(OUTER_EARLY) --seed 2 || status=1; \
	exit $$status

# Fewest wrong LDPC parity bits that let a trial displace a right closed
# form of two wrong bits, judged by the three passes of the explanation and
# by the former rule for comparison. It searches random pairs and trials
# placed on parity sets that three passes leave, and stays outside CI for
# its run time. The search is a heuristic, so its figures bound the minimum
# from above.
OUTER_DISPLACE_DRAWS   ?= 2000
OUTER_DISPLACE_SECONDS ?= 1800

$(BUILD)/model/azr_outer_displace_test: dv/model/azr_outer_displace_test.cpp $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(dir $@)
	g++ $(CXXFLAGS) -pthread -o $@ dv/model/azr_outer_displace_test.cpp $(MODEL_SRC)

test-outer-displace: $(BUILD)/model/azr_outer_displace_test
	$< --draws $(OUTER_DISPLACE_DRAWS) --seconds $(OUTER_DISPLACE_SECONDS) --threads $(OUTER_THREADS)

.PHONY: test-outer-displace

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

TOP_CASES_large := smoke random scales adapt_cut reset_mid truncation outer hard_easy full_reset sink_stall dr1_ready dr1_stall dr8 \
                   adapt adapt_trunc adapt_stall asperity_edge erasure512 dropouts regs reset_first reset_idle \
                   erased_sector no_signal wrong_cw bch_bias stale_set line_rate stop_pass stop_run buffer_passes \
                   stop_hard first_pass_stop overrun_victim overrun_waiting overrun_later overrun_run overrun_first \
                   overrun_new overrun_outer dr22_ready dr22_stall interleave line_rate_pair dr21 dr21_gap yield \
                   erased_cut array_run lms_victim overrun_erased shared_checks parity_bits pair_first \
                   closed_pair stop_drain parity_chain
TOP_CASES_small := small_smoke small_random small_scales small_hard_easy small_adapt small_line_rate small_wrong_cw \
                   small_overrun small_yield small_erased_cut small_lms_victim small_shared_checks \
                   small_parity_bits small_pair_first small_closed_pair small_stop_drain small_parity_chain

# Cases that fail on the current design, listed as known issues in the test
# plan. They run and report, but do not fail the target.
TOP_KNOWN       :=

TOP_SRC         := $(shell cat rtl/azr_large.f dv/tb/azr_tb.f)

$(BUILD)/top-%/vlt/azr_tb: $(MODEL_VLT_LIB) $(TOP_SRC)
	$(call vlt_build,$(@D),azr_tb,$(VLT_FLAGS) -f rtl/azr_$*.f -f dv/tb/azr_tb.f $(abspath $(MODEL_VLT_LIB)))

# One target per case and simulator. The case runner puts the case's own seed
# in place of {seed}, which also draws the random initial state.
define TOP_RULES
test-top-vlt-$(1): $$(addprefix top-vlt-$(1)-,$$(TOP_CASES_$(1)))
test-top-sim-$(1): $$(addprefix top-sim-$(1)-,$$(TOP_CASES_$(1)))

top-vlt-$(1)-%: $(BUILD)/top-$(1)/vlt/azr_tb
	mkdir -p $(COV_DATA)
	rm -f $(COV_DATA)/top-$(1)-$$*.dat
	scripts/azr_run_cases.sh verilator $(BUILD)/top-$(1)/vlt 1 "$$(TOP_KNOWN)" \
	  "$$(abspath $$<) $$(call VLT_RANDOM,{seed}) +verilator+coverage+file+$(COV_DATA)/top-$(1)-$$*.dat" $$*

top-sim-$(1)-%: $(MODEL_SIM_LIB).so
	scripts/azr_run_cases.sh simulator $(BUILD)/top-$(1)/sim 1 "$$(TOP_KNOWN)" \
	  "$(SIM_RUN) $(call small_define,$(1)) -f rtl/azr_$(1).f -f dv/tb/azr_tb.f $$(SIM_MODEL) -I dv/model \
	  $(SIM_TOP) azr_tb $(SIM_SEED) {seed} $$(call SIM_RANDOM,{seed},azr_top)" $$*

.PHONY: test-top-vlt-$(1) test-top-sim-$(1)
endef
$(foreach b,$(BUILDS),$(eval $(call TOP_RULES,$(b))))

# Large build on the macro simulation models of the RAM wrapper
test-top-macros: $(MODEL_SIM_LIB).so
	mkdir -p $(BUILD)/top-macros/sim
	{ time $(SIM_RUN) +define+AZR_SYNTH_MACROS -f rtl/azr_large.f dv/ram/*.sv -f dv/tb/azr_tb.f \
	  $(SIM_MODEL) -I dv/model $(SIM_TOP) azr_tb $(SIM_SEED) 1 $(call SIM_RANDOM,1,azr_top) \
	  +case=dv/tests/cases/smoke.txt > $(BUILD)/top-macros/sim/smoke.log 2>&1; } 2> $(BUILD)/top-macros/sim/smoke.time \
	  || { tail -n 40 $(BUILD)/top-macros/sim/smoke.log; exit 1; }
	echo "simulator macros smoke: $$(grep -E '^(PASS|FAIL)' $(BUILD)/top-macros/sim/smoke.log), $$($(TIMES) $(BUILD)/top-macros/sim/smoke.time)"

test-top: $(foreach b,$(BUILDS),test-top-vlt-$(b) test-top-sim-$(b)) test-top-macros
test-vlt: $(foreach b,$(BUILDS),test-top-vlt-$(b)) $(UNIT_VLT_RUNS)

.PHONY: test-top test-top-macros test-vlt

# ============================================================================
# Mutants
# ============================================================================

MUTANT_UNITS ?= buffer detector intake ldpc outer output regs sched top

# Survivors without a killing test or a proof, listed as known issues
MUTANT_KNOWN ?= M34 M83 M88 M98

MUTANT_DIR   := $(BUILD)/mutants
MUTANT_IDS   := $(shell awk -F '\t' -v units=" $(MUTANT_UNITS) " \
                  'NR > 1 && index(units, " " $$2 " ") && $$9 !~ /^waived/ { print $$1 }' dv/mutants/mutants.tsv)
MUTANT_ARGS   = --units "$(MUTANT_UNITS)" --build $(MUTANT_DIR) --known "$(MUTANT_KNOWN)"

# One target per row, so rows share the job slots with the other targets.
# A row whose test is eqy runs its proof, dv/mutants/azr_<row>.eqy.
mutants: $(addprefix mutant-,$(MUTANT_IDS))
	python3 scripts/azr_mutant_run.py $(MUTANT_ARGS) --summary

mutant-%:
	python3 scripts/azr_mutant_run.py $(MUTANT_ARGS) --ids $* --sim "$(SIM_RUN) $(SIM_STOP)" --elab "$(SIM_ELAB)"

.PHONY: mutants

# ============================================================================
# Long runs, outside the test target
# ============================================================================

LONG_CASES_large := long200 long200_hi
LONG_CASES_small := small_long200 small_long200_hi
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
	  grep -E '^summary: (first|budget|[0-9]+ detector|steady|stop times|latency against|[0-9]+ yielded)' \
	    $(BUILD)/top-$*/vlt/$$case.log | sed 's/^/  /' || true; \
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

# Line and branch points of the RTL and the testbench cover points, merged
# from the Verilator runs of make test. The testbench and model files are
# left out by dv/coverage/azr_cov.vlt, and the exclusions in the RTL are
# marked where they stand. A case listed in TOP_KNOWN may end without data.
COV_TARGET   := 90

# Cover points never hit, listed as known issues in the README: the
# detector engine's c_stale_response in the top-level testbench, which the
# detector unit test reaches with a held sample port, and the hand-off's
# c_abandon_waiting, an overrun victim that waits in the hand-off register
# at its marker, which no case reaches
COV_KNOWN    := azr_det_engine_=1 azr_sched_handoff__S5=1
COV_EXPECTED  = $(foreach b,$(BUILDS),$(foreach c,$(TOP_CASES_$(b)),$(COV_DATA)/top-$(b)-$(c).dat)) \
                $(UNIT_COV_DATA)

coverage: test-vlt
	status=0; \
	for file in $(COV_EXPECTED); do \
	  run=$$(basename $$file .dat); \
	  test -s $$file && continue; \
	  if [[ " $(TOP_KNOWN) " == *" $${run#top-*-} "* ]]; then echo "coverage: no data from $$run (known issue)"; \
	  else echo "coverage: no data from $$run"; status=1; fi; \
	done; \
	test $$status = 0
	verilator_coverage --write $(COV_DIR)/merged.dat $$(for file in $(COV_EXPECTED); do test -s $$file && echo $$file || true; done)
	rm -rf $(COV_DIR)/annotated
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log
	python3 scripts/azr_cov_report.py $(COV_DIR)/merged.dat --target $(COV_TARGET) --report $(COV_DIR)/report.txt \
	  --known $(COV_KNOWN)

.PHONY: coverage

# ============================================================================
# Formal
# ============================================================================

# Every task of every job must end in PASS, except the tasks in FORMAL_KNOWN,
# which fail on a known fault and are reported without failing the target.
# Each job runs its tasks one at a time, so JOBS bounds the solvers running.
# The same properties run as concurrent assertions, those of the small units
# on random stimulus in both simulators and those of the scheduler bound into
# the top-level testbench.
FORMAL_DIR   := $(BUILD)/formal
FORMAL_JOBS  := $(wildcard dv/formal/azr_*.sby)
FORMAL_SEEDS := 1 2 3
FORMAL_CASES := truncation random
FORMAL_KNOWN := azr_sched_mask/prove azr_sched_mask/fault azr_sched/reach
FORMAL_CHECK := dv/formal/azr_sched_own.sv dv/formal/azr_sched_stop_check.sv \
                dv/formal/azr_sched_mask.sv

formal: formal-prove formal-sim

formal-prove: $(addprefix formal-prove-,$(basename $(notdir $(FORMAL_JOBS))))
	test -n "$(FORMAL_JOBS)" || { echo "no formal jobs"; exit 1; }

formal-prove-%: dv/formal/%.sby
	mkdir -p $(FORMAL_DIR)/prove
	tasks=$$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$$/d;p}' $<); \
	test -n "$$tasks" || { echo "$<: no tasks"; exit 1; }; \
	for task in $$tasks; do rm -rf $(FORMAL_DIR)/prove/$*_$$task; done; \
	sby -f -j 1 --prefix $(FORMAL_DIR)/prove/$* $< > $(FORMAL_DIR)/prove/$*.log 2>&1 || true; \
	for task in $$tasks; do \
	  status=$$(cat $(FORMAL_DIR)/prove/$*_$$task/status 2>/dev/null | head -n 1 || true); \
	  if [[ " $(FORMAL_KNOWN) " == *" $*/$$task "* ]]; then \
	    echo "formal $* $$task: $${status:-NO STATUS} (known issue)"; continue; \
	  fi; \
	  echo "formal $* $$task: $${status:-NO STATUS}"; \
	  case "$$status" in PASS*) ;; *) grep -E 'summary|ERROR' $(FORMAL_DIR)/prove/$*.log | tail -n 20; exit 1;; esac; \
	done

$(FORMAL_DIR)/vlt/azr_formal_tb: $(shell cat dv/formal/azr_formal_tb.f)
	$(call vlt_build,$(@D),azr_formal_tb,$(VLT_BASE) -f dv/formal/azr_formal_tb.f)

formal-sim: $(addprefix formal-vlt-seed,$(FORMAL_SEEDS)) $(addprefix formal-sim-seed,$(FORMAL_SEEDS)) \
            $(addprefix formal-top-,$(FORMAL_CASES))

formal-vlt-seed%: $(FORMAL_DIR)/vlt/azr_formal_tb
	$< +seed=$* $(call VLT_RANDOM,$*) \
	  > $(FORMAL_DIR)/vlt/seed$*.log 2>&1 || { tail -n 20 $(FORMAL_DIR)/vlt/seed$*.log; exit 1; }
	echo "verilator formal wrappers seed $*: $$(grep -E '^PASS' $(FORMAL_DIR)/vlt/seed$*.log)"

formal-sim-seed%:
	mkdir -p $(FORMAL_DIR)/sim
	$(SIM_RUN) -f dv/formal/azr_formal_tb.f $(SIM_TOP) azr_formal_tb $(SIM_SEED) $* +seed=$* \
	  > $(FORMAL_DIR)/sim/seed$*.log 2>&1 || { tail -n 20 $(FORMAL_DIR)/sim/seed$*.log; exit 1; }
	echo "simulator formal wrappers seed $*: $$(grep -E '^PASS' $(FORMAL_DIR)/sim/seed$*.log)"

formal-top-%:
	mkdir -p $(FORMAL_DIR)/sim
	$(SIM_RUN) -f rtl/azr_large.f -f dv/tb/azr_tb.f $(FORMAL_CHECK) $(MODEL_DPI) -I dv/model \
	  $(SIM_TOP) azr_tb +case=dv/tests/cases/$*.txt \
	  > $(FORMAL_DIR)/sim/top-$*.log 2>&1 || { tail -n 20 $(FORMAL_DIR)/sim/top-$*.log; exit 1; }
	echo "simulator $* with the ownership, stop-time and segment mask checkers: $$(grep -E '^(PASS|FAIL)' $(FORMAL_DIR)/sim/top-$*.log)"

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

# Operating point: each set is a list of sweep runs, each run's keys joined
# by colons. A run with check=0 compares settings at fixed SNRs, any other
# must bracket an SFR of 1e-2 for every setting. The registers set holds
# the earlier density and register runs, and the other sets sweep one lever
# each at 4 metric units per nat. Every set stays on three threads.
SWEEP_SRC   := dv/perf/azr_sweep.cpp $(filter-out %/azr_dpi.cpp,$(MODEL_SRC))
SWEEP_BASE  := block=16 threads=3 seed=11
SWEEP_NAMES := registers scales caps density carry

SWEEP_SETS_registers := \
  density=1.5:snr=13.5,13.6,13.7,13.8:llr_units=3:ldpc=0x8886,0x88c6,0x89c6:sectors=480:failures=24 \
  density=1.75:snr=14.6,14.7,14.8,14.9:llr_units=3:ldpc=0x8886,0x88c6,0x8cc6,0x89c6:sectors=480:failures=24 \
  density=2.0:snr=15.8,15.9,16.0,16.1:llr_units=3:ldpc=0x8886,0x88c6,0x89c6:sectors=480:failures=24 \
  density=2.25:snr=17.2,17.3,17.4,17.5:llr_units=3:ldpc=0x8886,0x88c6,0x89c6:sectors=480:failures=24 \
  density=2.5:snr=18.7,18.8,18.9,19.0:llr_units=3:ldpc=0x8886,0x88c6,0x89c6:sectors=480:failures=24 \
  density=1.75:snr=14.8,14.85,14.9:llr_units=3:ldpc=0x89c6,0x89a6,0x89c5,0x89c7:sectors=384:failures=24:check=0 \
  density=1.75:snr=14.8,14.85,14.9:llr_units=2,4:ldpc=0x89c6:sectors=384:failures=24:check=0 \
  density=1.75:snr=14.7,14.75,14.8,14.85:llr_units=4:ldpc=0x8986,0x89c6,0x8886:sectors=480:failures=24

# SCALE words 0x0L0D, LDPC_SCALE L and DET_SCALE D from 4 to 8
SWEEP_SCALES := 0x0404,0x0405,0x0406,0x0407,0x0408,0x0504,0x0505,0x0506,0x0507,0x0508,0x0604,0x0605,0x0606,0x0607,0x0608,0x0704,0x0705,0x0706,0x0707,0x0708,0x0804,0x0805,0x0806,0x0807,0x0808

SWEEP_SETS_scales := \
  density=1.75:snr=14.7,14.75,14.8,14.85:llr_units=4:ldpc=0x8986:scale=$(SWEEP_SCALES):sectors=240:failures=24

# First caps 8 to 12, each with the later cap that fits behind an easy
# sector, at unit scales and at LDPC_SCALE 5/8
SWEEP_SETS_caps := \
  density=1.75:snr=14.7,14.75,14.8,14.825,14.85:llr_units=4:ldpc=0x8986,0x8896,0x87a6,0x86b6,0x85c6:scale=0x0808,0x0508:sectors=480:failures=24

# Densities 1.0 to 1.75 at jitter 0.03 and 0.10, each on its own SNR grid,
# at the reset values of LDPC and SCALE
SWEEP_SETS_density := \
  density=1.0:jitter=0.03:snr=11.8,11.85,11.9,11.95,12.0,12.05,12.1,12.15,12.2:llr_units=4:ldpc=0x8986:sectors=480:failures=24 \
  density=1.0:jitter=0.10:snr=12.1,12.15,12.2,12.25,12.3,12.35,12.4,12.45,12.5:llr_units=4:ldpc=0x8986:sectors=480:failures=24 \
  density=1.25:jitter=0.03:snr=12.5,12.55,12.6,12.65,12.7,12.75,12.8,12.85,12.9:llr_units=4:ldpc=0x8986:sectors=480:failures=24 \
  density=1.25:jitter=0.10:snr=13.0,13.05,13.1,13.15,13.2,13.25,13.3,13.35,13.4:llr_units=4:ldpc=0x8986:sectors=480:failures=24 \
  density=1.5:jitter=0.03:snr=13.5,13.55,13.6,13.65,13.7,13.75,13.8,13.85,13.9:llr_units=4:ldpc=0x8986:sectors=480:failures=24 \
  density=1.5:jitter=0.10:snr=14.1,14.15,14.2,14.25,14.3,14.35,14.4,14.45,14.5:llr_units=4:ldpc=0x8986:sectors=480:failures=24 \
  density=1.75:jitter=0.03:snr=14.65,14.7,14.75,14.8,14.85,14.9:llr_units=4:ldpc=0x8986:sectors=480:failures=24 \
  density=1.75:jitter=0.10:snr=15.1,15.15,15.2,15.25,15.3,15.35,15.4,15.45,15.5:llr_units=4:ldpc=0x8986:sectors=480:failures=24

# Check messages kept from run to run, at the least demand of the caps and
# scales sets and at the first cap of 12
SWEEP_SETS_carry := \
  density=1.75:snr=14.6,14.65,14.7,14.75,14.8,14.85,14.9:llr_units=4:ldpc=0x8986,0x85c6:scale=0x0508:carry=0,1:sectors=480:failures=24

$(BUILD)/perf/azr_sweep: $(SWEEP_SRC) $(MODEL_HDR)
	mkdir -p $(dir $@)
	g++ $(CXXFLAGS) -pthread -o $@ $(SWEEP_SRC)

# One set, runs in turn, every run of the set before the verdict
$(addprefix perf-sweep-,$(SWEEP_NAMES)): perf-sweep-%: $(BUILD)/perf/azr_sweep
	( status=0; \
	  for set in $(SWEEP_SETS_$*); do \
	    $< $(SWEEP_BASE) $${set//:/ } || status=1; \
	  done; exit $$status ) 2>&1 | tee $(BUILD)/perf/perf-sweep-$*.log

# The sets one after another, so a parallel make never runs two at once
perf-sweep: $(BUILD)/perf/azr_sweep
	status=0; \
	for name in $(SWEEP_NAMES); do \
	  $(MAKE) --no-print-directory perf-sweep-$$name || status=1; \
	done; exit $$status

.PHONY: $(addprefix perf-sweep-,$(SWEEP_NAMES))
.PHONY: perf perf-quick perf-sweep
