# ============================================================================
# Makefile : lint, test, elab, synthesis and layout of Azumaya-RDC
# ============================================================================

include tools/tools.mk

SHELL        := /bin/bash
.SHELLFLAGS  := -eu -o pipefail -c
BUILD        ?= build
JOBS         ?= $(shell nproc)
BUILDS       := large small

# Every target shares one pool of JOBS slots, the C++ builds of Verilator
# included, so the simulations of both simulators run side by side.
MAKEFLAGS    += -j$(JOBS) --output-sync=target

MODEL_SRC    := $(filter-out %_test.cpp,$(wildcard dv/model/*.cpp))
MODEL_HDR    := $(wildcard dv/model/*.h)
CXXFLAGS     := -O2 -std=c++17 -Wall -Wextra -Idv/model

# Testbench builds of Verilator, one per testbench and build. They count line
# and branch coverage, so the test runs also give the coverage data.
VLT_WAIVERS  := rtl/azr_lint.vlt
VLT_BASE     := --cc --exe --main --timing --assert -Wall --x-assign unique --x-initial unique $(VLT_WAIVERS)
VLT_FLAGS    := $(VLT_BASE) -Wno-fatal -Wno-UNUSEDPARAM \
                --coverage-line --coverage-user --output-split 3000 --output-split-cfuncs 3000 \
                -CFLAGS "-I$(CURDIR)/dv/model" dv/coverage/azr_cov.vlt

# Optimization of the generated C++. The code run once at start-up is a
# quarter of it and is compiled without optimization.
VLT_OPT      := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Reference model, compiled once for every testbench run. Verilator links
# the archive and the simulator loads the shared library, so neither compiles
# the model again for each build or run. The DPI header is the standard one
# that Verilator ships.
MODEL_OBJ_DIR := $(BUILD)/model-lib
MODEL_VLT_LIB := $(MODEL_OBJ_DIR)/libazr_model.a
MODEL_SIM_LIB := $(MODEL_OBJ_DIR)/libazr_model
MODEL_OBJ     := $(patsubst dv/model/%.cpp,$(MODEL_OBJ_DIR)/%.o,$(MODEL_SRC))
DPI_INCLUDE    = $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

$(MODEL_OBJ_DIR)/%.o: dv/model/%.cpp $(MODEL_HDR)
	mkdir -p $(@D)
	g++ $(CXXFLAGS) -fPIC -I$(DPI_INCLUDE) -c -o $@ $<

$(MODEL_VLT_LIB): $(MODEL_OBJ)
	rm -f $@
	ar rcs $@ $^

$(MODEL_SIM_LIB).so: $(MODEL_OBJ)
	g++ -shared -o $@ $^

# Random initial state drawn from the run's seed
VLT_RANDOM    = +verilator+rand+reset+2 +verilator+seed+$(1)

# Wall and CPU time (user and system) of a timed step, children included
export TIMEFORMAT := %R %U %S
TIMES         = awk '{ wall += $$1; cpu += $$2 + $$3 } END { printf "%.0f s wall, %.0f s CPU", wall, cpu }'

# Folder, top module, Verilator arguments. The C++ build takes its jobs from
# the same pool as every other target.
define vlt_build
	mkdir -p $(1)
	{ time verilator $(3) --top-module $(2) --Mdir $(1) -o $(2) > $(1)/build.log 2>&1; } 2> $(1)/verilate.time \
	  || { tail -n 40 $(1)/build.log; exit 1; }
	{ time $(MAKE) --no-print-directory -C $(1) -f V$(2).mk $(VLT_OPT) > $(1)/make.log 2>&1; } 2> $(1)/compile.time \
	  || { tail -n 40 $(1)/make.log; exit 1; }
	echo "verilator build $(1): verilation $$($(TIMES) $(1)/verilate.time), C++ $$($(TIMES) $(1)/compile.time)"
endef

# ============================================================================
# Top level
# ============================================================================

.PHONY: all lint test elab synth gen gen-check tools-check clean
.SECONDARY:
all: lint test elab

# ============================================================================
# Lint
# ============================================================================

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall $(VLT_WAIVERS) -f rtl/azr_$*.f --top-module azr_top
	slang -f rtl/azr_$*.f --top azr_top --error-limit 20

# ============================================================================
# Elaboration by synthesis
# ============================================================================

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD)/elab-$*
	$(SYN_LINT) --top azr_top -f rtl/azr_$*.f > $(BUILD)/elab-$*/lint.log 2>&1 \
	  || { cat $(BUILD)/elab-$*/lint.log; exit 1; }
	tail -n 5 $(BUILD)/elab-$*/lint.log

# ============================================================================
# Synthesis at the slow corner
# ============================================================================

# Not part of CI. The builds run one after the other, because each needs
# several GB of memory.
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS    = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
                  AO_RVT_SS_nldm_211120.lib.gz \
                  INVBUF_RVT_SS_nldm_220122.lib.gz \
                  OA_RVT_SS_nldm_211120.lib.gz \
                  SEQ_RVT_SS_nldm_220123.lib \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACROS  = $(addprefix $(ASAP7_LIB_DIR)/, \
                  fakeram7_256x256.lib \
                  fakeram_256x128.lib \
                  fakeram_256x64.lib \
                  fakeram7_256x32.lib \
                  fakeram7_2048x39.lib \
                  fakeregfile_64x64.lib)

synth: $(addprefix synth-,$(BUILDS))
.NOTPARALLEL: synth

synth-%:
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(BUILD)/synth-$*
	mkdir -p $(BUILD)/synth-$*
	SYNTH_SDC=syn/azr.sdc $(SYN_RUN) rtl/azr_$*.f $(BUILD)/synth-$* $(JOBS) \
	  $(SYNTH_LIBS) $(SYNTH_MACROS) > $(BUILD)/synth-$*/synth.log 2>&1 \
	  || { tail -n 40 $(BUILD)/synth-$*/synth.log; exit 1; }
	cat $(BUILD)/synth-$*/units.rpt
	awk '/^estimated_slack/ { found = 1; if ($$2 !~ /^[0-9.]+$$/) bad = 1 } \
	  END { exit !(found && !bad) }' $(BUILD)/synth-$*/units.rpt \
	  || { echo "synth-$*: clock missed or no slack reported"; exit 1; }

# ============================================================================
# Layout, unit by unit
# ============================================================================

# Not part of CI. Flow, units and reports are described in doc/layout.rst.
include syn/pnr.mk

# ============================================================================
# Tests
# ============================================================================

# Model self-test
$(BUILD)/model/azr_model_test: dv/model/azr_model_test.cpp $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(dir $@)
	g++ $(CXXFLAGS) -o $@ dv/model/azr_model_test.cpp $(MODEL_SRC)

test-model: $(BUILD)/model/azr_model_test
	$<

include dv/tests.mk
include syn/equiv.mk
include dv/gls/gls.mk

test: test-model test-units test-top

# ============================================================================
# Generated tables
# ============================================================================

gen:
	python3 scripts/azr_gen_ldpc.py
	python3 scripts/azr_gen_gf.py

gen-check: gen
	git diff --exit-code rtl/azr_ldpc_code_pkg.sv dv/model/azr_ldpc_code.h rtl/azr_gf_pkg.sv

tools-check:
	for tool in $(TOOLS_NEEDED); do command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done

clean:
	rm -rf $(BUILD)
