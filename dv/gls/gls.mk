# ============================================================================
# gls.mk : gate-level runs of the unit netlists
# ============================================================================

GLS_DIR        := $(BUILD)/gls-$(EQ_BUILD)
CELL_MODEL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS     = $(sort $(wildcard $(CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(CELL_MODEL_DIR)/empty.v
GLS_LIBRARY     = $(call SIM_LIBRARY,$(CELL_MODELS) $(wildcard dv/ram/*.sv))

# ============================================================================
# Reset from unknown state
# ============================================================================

# Outputs named *valid or *ready, pready, pslverr and irq are checked in
# every unit. The lists below add the other control outputs, by name or bit
# range of the netlist's flat port. The three event flags of the intake sit
# above the word and erasure counts.
GLS_CONTROL_azr_regs   := cfg
GLS_CONTROL_azr_intake := in_beat in_mark mark_pending evt
GLS_CONTROL_azr_output := events busy
GLS_CONTROL_azr_sched  := smp_sel cancel_tag stop_tag idle receiving held events alloc_tag alloc_cancel
GLS_CONTROL_azr_lms    := taps
GLS_CONTROL_azr_det_engine := can_accept idle smp_req lel_req wr_req wr_last
GLS_CONTROL_azr_det_dispatch := eng_accept eng_smp_grant eng_lel_grant eng_wr_grant
GLS_CONTROL_azr_ldpc_runs := preload_start stop_request release_run end_start
GLS_CONTROL_azr_ldpc_preload := done
GLS_CONTROL_azr_ldpc_endpass := done
GLS_CONTROL_azr_ldpc_bch := done
GLS_CONTROL_azr_ldpc_ports := grant_preload buffer_empty
GLS_CONTROL_azr_ldpc_cnu   := layer_done layer_unsatisfied

# The LDPC variable nodes and stores have no output that the reset bench
# takes as control, only data that stays unknown until its first write, so
# they are left out of the bench.
GLS_NO_CONTROL := azr_ldpc_vnu azr_ldpc_cmem azr_ldpc_qstore azr_ldpc_qstore_slice azr_ldpc_pmem
GLS_UNITS      ?= $(filter-out $(GLS_NO_CONTROL),$(EQ_UNITS))

# Folder, netlist, top module, label
define gls_reset
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	test -s $(2) || { echo "$(4): no netlist $(2)"; exit 1; }
	mkdir -p $(1)
	python3 dv/gls/azr_gls_gen.py reset --netlist $(2) --top $(3) --control "$(GLS_CONTROL_$(3))" \
	  --out $(1)/azr_gls_reset_tb.sv
	$(SIM_RUN) $(SIM_GATES) $(GLS_LIBRARY) $(2) $(1)/azr_gls_reset_tb.sv \
	  $(SIM_TOP) azr_gls_reset_tb > $(1)/run.log 2>&1 \
	  || { grep -v '^unknown' $(1)/run.log | tail -n 20; exit 1; }
	grep -E '^PASS' $(1)/run.log | sed 's/^/$(4): /' \
	  || { echo "$(4): no verdict"; exit 1; }
endef

gls-reset: $(addprefix gls-reset-,$(GLS_UNITS))

gls-reset-%: $(EQ_DIR)/%/in/net.v dv/gls/azr_gls_gen.py
	$(call gls_reset,$(GLS_DIR)/reset-$*,$<,$*,gls-reset synthesized)

# Routed netlists of make pnr in this build folder
GLS_ROUTED     = $(filter-out $(GLS_NO_CONTROL),$(EQ_ROUTED))
gls-reset-routed: $(if $(GLS_ROUTED),$(addprefix gls-reset-routed-,$(GLS_ROUTED)),equiv-routed-none)

gls-reset-routed-%: dv/gls/azr_gls_gen.py
	$(call gls_reset,$(GLS_DIR)/reset-routed-$*,$(call routed_netlist,$*),$*,gls-reset routed)

# The same bench with reset never asserted must find unknown control
# outputs in the azr_regs netlist, or the check proves nothing.
gls-reset-probe: $(EQ_DIR)/azr_regs/in/net.v dv/gls/azr_gls_gen.py
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(GLS_DIR)/reset-probe
	python3 dv/gls/azr_gls_gen.py reset --no-reset --netlist $< --top azr_regs \
	  --control "$(GLS_CONTROL_azr_regs)" --out $(GLS_DIR)/reset-probe/azr_gls_reset_tb.sv
	status=0; \
	$(SIM_RUN) $(SIM_GATES) $(GLS_LIBRARY) $< $(GLS_DIR)/reset-probe/azr_gls_reset_tb.sv \
	  $(SIM_TOP) azr_gls_reset_tb > $(GLS_DIR)/reset-probe/run.log 2>&1 || status=$$?; \
	grep -E '^FAIL azr_regs: control outputs unknown' $(GLS_DIR)/reset-probe/run.log | sed 's/^/gls-reset-probe: exit '$$status', /' \
	  && test $$status != 0 \
	  || { echo "gls-reset-probe: unknown outputs not found without reset"; exit 1; }

.PHONY: gls-reset gls-reset-routed gls-reset-probe

# ============================================================================
# Top-level case with unit netlists
# ============================================================================

# Units whose netlist stands in for the RTL in azr_top. One netlist serves
# every instance of its unit, so that of the window engine stands in for all
# engines of the detector. The other units stay RTL, on the simulation models
# of the macros. A unit is added by its module name, which must also be the
# name of its file in rtl/ (GLS_EXTRA_UNITS on the command line).
GLS_OTHER_UNITS ?= azr_regs azr_intake azr_output azr_sched azr_lms azr_sector_buffer azr_outer
GLS_DET_UNITS   ?= azr_det_engine azr_det_dispatch
GLS_LDPC_UNITS  ?= azr_ldpc_ctrl azr_ldpc_cnu azr_ldpc_endpass azr_ldpc_runs azr_ldpc_preload azr_ldpc_ports \
                   azr_ldpc_bch azr_ldpc_vnu azr_ldpc_cmem azr_ldpc_qstore azr_ldpc_pmem
GLS_EXTRA_UNITS ?=
GLS_TOP_UNITS   ?= $(GLS_OTHER_UNITS) $(GLS_DET_UNITS) $(GLS_LDPC_UNITS) $(GLS_EXTRA_UNITS)
# The smoke case missed two single-cell changes of the engine netlist that
# the random case found, so the random case is the one that signs off.
GLS_CASE        ?= random
GLS_SEED        ?= 7

GLS_TOP_DIR     := $(GLS_DIR)/top
GLS_TOP_GATES    = $(foreach unit,$(GLS_TOP_UNITS),$(GLS_TOP_DIR)/$(unit)_gates.v $(GLS_TOP_DIR)/$(unit)_wrapper.sv)

# The netlist's module is renamed, and a wrapper of the RTL's name, with the
# RTL's parameters, delays its outputs.
$(GLS_TOP_DIR)/%_gates.v: $(EQ_DIR)/%/in/net.v
	mkdir -p $(@D)
	sed -E 's/^module $*\(/module $*_gates(/' $< > $@
	grep -q '^module $*_gates(' $@ || { echo "$@: module $* not renamed"; exit 1; }

$(GLS_TOP_DIR)/%_wrapper.sv: $(GLS_TOP_DIR)/%_gates.v rtl/%.sv dv/gls/azr_gls_gen.py
	python3 dv/gls/azr_gls_gen.py wrapper --netlist $< --top $* --gates $*_gates --rtl rtl/$*.sv --out $@

# Folder, netlists and wrappers, units, label, further simulator options.
# Wall time, CPU time and peak memory are those of the whole simulator run,
# compilation included.
define gls_case
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(1)
	status=0; \
	/usr/bin/time -f '%e %U %S %M' -o $(1)/$(GLS_CASE).time \
	$(SIM_RUN) $(SIM_GATES) $(5) +define+AZR_SYNTH_MACROS $(GLS_LIBRARY) \
	  $(filter-out $(foreach unit,$(3),rtl/$(unit).sv),$(shell cat $(EQ_LIST))) $(2) \
	  -f dv/tb/azr_tb.f $(SIM_MODEL) -I dv/model $(SIM_TOP) azr_tb $(SIM_SEED) $(GLS_SEED) \
	  +case=dv/tests/cases/$(GLS_CASE).txt > $(1)/$(GLS_CASE).log 2>&1 || status=$$?; \
	verdict=$$(grep -m1 -E '^(PASS|FAIL)' $(1)/$(GLS_CASE).log || echo "no verdict"); \
	usage=$$(tail -n 1 $(1)/$(GLS_CASE).time \
	  | awk '{ printf "%.0f s wall, %.0f s CPU, %.1f GB", $$1, $$2 + $$3, $$4 / 1048576 }'); \
	echo "$(4) $(GLS_CASE) with $(strip $(3)): exit $$status, $$verdict, $$usage" | tee $(1)/result.txt
endef

# Elaboration alone is timed first, so that the compile time of the design
# is known apart from the run.
gls-top: $(GLS_TOP_GATES) $(MODEL_SIM_LIB).so
	mkdir -p $(GLS_TOP_DIR)
	/usr/bin/time -f '%e %M' -o $(GLS_TOP_DIR)/elab.time \
	$(SIM_ELAB) $(SIM_GATES) +define+AZR_SYNTH_MACROS $(GLS_LIBRARY) \
	  $(filter-out $(foreach unit,$(GLS_TOP_UNITS),rtl/$(unit).sv),$(shell cat $(EQ_LIST))) $(GLS_TOP_GATES) \
	  -f dv/tb/azr_tb.f -I dv/model $(SIM_TOP) azr_tb > $(GLS_TOP_DIR)/elab.log 2>&1 \
	  || { tail -n 30 $(GLS_TOP_DIR)/elab.log; exit 1; }
	echo "gls-top elaboration alone: $$(tail -n 1 $(GLS_TOP_DIR)/elab.time \
	  | awk '{ printf "%.0f s wall, %.1f GB", $$1, $$2 / 1048576 }')" | tee $(GLS_TOP_DIR)/elab.txt
	$(call gls_case,$(GLS_TOP_DIR),$(GLS_TOP_GATES),$(GLS_TOP_UNITS),gls-top)
	grep -q ', PASS seed' $(GLS_TOP_DIR)/result.txt && grep -q 'exit 0,' $(GLS_TOP_DIR)/result.txt \
	  || { tail -n 30 $(GLS_TOP_DIR)/$(GLS_CASE).log; exit 1; }

# ============================================================================
# Top-level case in Verilator
# ============================================================================

# Verilator takes no UDP tables, so the cells run on two-state models that
# dv/gls/azr_gls_cells.py writes from the Liberty files of synthesis. The
# design starts from a random two-state value, as in make test-top-vlt-large.
# Every cell register updates by nonblocking assignment, so the wrappers
# delay nothing. A verilation of every netlist of gls-top needs more than
# 9 GB, so Verilator runs a small set by default (GLS_VLT_UNITS).
GLS_VLT_UNITS   ?= azr_regs azr_ldpc_ctrl
GLS_VLT_DIR     := $(GLS_DIR)/top-vlt
GLS_CELLS       := $(GLS_VLT_DIR)/azr_gls_cells.v
GLS_VLT_GATES    = $(foreach unit,$(GLS_VLT_UNITS),$(GLS_TOP_DIR)/$(unit)_gates.v $(GLS_VLT_DIR)/$(unit)_wrapper.sv)
GLS_VLT_FLAGS   := --cc --exe --main --timing --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
                   -Wno-style --output-split 3000 --output-split-cfuncs 3000 -CFLAGS "-I$(CURDIR)/dv/model"

$(GLS_CELLS): dv/gls/azr_gls_cells.py
	mkdir -p $(@D)
	python3 dv/gls/azr_gls_cells.py $(addprefix --lib ,$(SYNTH_LIBS)) --out $@

$(GLS_VLT_DIR)/%_wrapper.sv: $(GLS_TOP_DIR)/%_gates.v rtl/%.sv dv/gls/azr_gls_gen.py
	mkdir -p $(@D)
	python3 dv/gls/azr_gls_gen.py wrapper --netlist $< --top $* --gates $*_gates --rtl rtl/$*.sv --delay 0 --out $@

# The models against the kit's cells, in the four-state simulator: every
# input pattern of each gate, random stimulus of each register
GLS_CELLS_CHECK := $(GLS_VLT_DIR)/cells-check

gls-cells: dv/gls/azr_gls_cells.py
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(GLS_CELLS_CHECK)
	python3 dv/gls/azr_gls_cells.py $(addprefix --lib ,$(SYNTH_LIBS)) --out $(GLS_CELLS_CHECK)/azr_gls_cells_model.v \
	  --bench $(GLS_CELLS_CHECK)/azr_gls_cells_tb.sv
	$(SIM_RUN) $(SIM_GATES) $(GLS_LIBRARY) $(GLS_CELLS_CHECK)/azr_gls_cells_model.v $(GLS_CELLS_CHECK)/azr_gls_cells_tb.sv \
	  $(SIM_TOP) azr_gls_cells_tb > $(GLS_CELLS_CHECK)/run.log 2>&1 || { grep -m 20 -E 'differ|rror' $(GLS_CELLS_CHECK)/run.log; exit 1; }
	grep -E '^PASS' $(GLS_CELLS_CHECK)/run.log | sed 's/^/gls-cells: /' || { echo "gls-cells: no verdict"; exit 1; }

# The build is redone when the set of units changes
$(GLS_VLT_DIR)/units.txt: FORCE
	mkdir -p $(@D)
	echo "$(strip $(GLS_VLT_UNITS))" > $@.new
	cmp -s $@.new $@ || mv $@.new $@
	rm -f $@.new

$(GLS_VLT_DIR)/azr_tb: $(GLS_VLT_DIR)/units.txt $(GLS_CELLS) $(GLS_VLT_GATES) $(MODEL_VLT_LIB) $(TOP_SRC)
	$(call vlt_build,$(@D),azr_tb,$(GLS_VLT_FLAGS) +define+AZR_SYNTH_MACROS $(GLS_CELLS) $(wildcard dv/ram/*.sv) \
	  $(filter-out $(foreach unit,$(GLS_VLT_UNITS),rtl/$(unit).sv),$(shell cat $(EQ_LIST))) $(GLS_VLT_GATES) \
	  -f dv/tb/azr_tb.f $(abspath $(MODEL_VLT_LIB)))

gls-top-vlt: $(GLS_VLT_DIR)/azr_tb
	status=0; \
	/usr/bin/time -f '%e %U %S %M' -o $(GLS_VLT_DIR)/$(GLS_CASE).time \
	$< $(call VLT_RANDOM,$(GLS_SEED)) +case=dv/tests/cases/$(GLS_CASE).txt > $(GLS_VLT_DIR)/$(GLS_CASE).log 2>&1 || status=$$?; \
	verdict=$$(grep -m1 -E '^(PASS|FAIL)' $(GLS_VLT_DIR)/$(GLS_CASE).log || echo "no verdict"); \
	usage=$$(tail -n 1 $(GLS_VLT_DIR)/$(GLS_CASE).time \
	  | awk '{ printf "%.0f s wall, %.0f s CPU, %.0f MB", $$1, $$2 + $$3, $$4 / 1024 }'); \
	echo "gls-top-vlt $(GLS_CASE) with $(strip $(GLS_VLT_UNITS)): exit $$status, $$verdict, $$usage" | tee $(GLS_VLT_DIR)/result.txt; \
	test $$status = 0 && grep -q ', PASS seed' $(GLS_VLT_DIR)/result.txt \
	  || { tail -n 30 $(GLS_VLT_DIR)/$(GLS_CASE).log; exit 1; }

.PHONY: gls-top-vlt gls-cells FORCE

# A unit netlist with one cell changed, alone in place of the RTL, must make
# the testbench report a mismatch, or the case says nothing of that unit's
# netlist. The run ends at the first error, and a build error is no such
# failure. The azr_regs copy is that of make equiv-probe. In the window
# engine's copy, which stands in for all engines, the cell that drives bit 0
# of the sample read address becomes its complement (GLS_PROBE_NET). The
# same change on bit 0 of the extrinsic write word passes smoke and fails
# random.
GLS_PROBE_DIR  := $(GLS_DIR)/top-probe
GLS_PROBES     ?= azr_regs azr_det_engine
GLS_PROBE_NET_azr_det_engine := smp_addr[0]

$(GLS_PROBE_DIR)-azr_regs/changed.v: $(EQ_PROBE_DIR)/in/net.v
	mkdir -p $(@D)
	cp $< $@

# The copy is made again in every run, since the net can be set on the
# command line.
$(GLS_PROBE_DIR)-%/changed.v: $(EQ_DIR)/%/in/net.v dv/gls/azr_gls_gen.py FORCE
	test -n '$(GLS_PROBE_NET_$*)' || { echo "$@: no net to change in $*"; exit 1; }
	mkdir -p $(@D)
	python3 dv/gls/azr_gls_gen.py probe --netlist $< --net '$(GLS_PROBE_NET_$*)' --out $@

gls-top-probe: $(addprefix gls-top-probe-,$(GLS_PROBES))

gls-top-probe-%: $(GLS_PROBE_DIR)-%/changed.v rtl/%.sv dv/gls/azr_gls_gen.py $(MODEL_SIM_LIB).so
	mkdir -p $(GLS_PROBE_DIR)-$*
	sed -E 's/^module $*\(/module $*_gates(/' $< > $(GLS_PROBE_DIR)-$*/$*_gates.v
	python3 dv/gls/azr_gls_gen.py wrapper --netlist $(GLS_PROBE_DIR)-$*/$*_gates.v --top $* \
	  --gates $*_gates --rtl rtl/$*.sv --out $(GLS_PROBE_DIR)-$*/$*_wrapper.sv
	$(call gls_case,$(GLS_PROBE_DIR)-$*,$(GLS_PROBE_DIR)-$*/$*_gates.v $(GLS_PROBE_DIR)-$*/$*_wrapper.sv,$*,$@,$(SIM_STOP))
	! grep -q 'exit 0,' $(GLS_PROBE_DIR)-$*/result.txt \
	  && grep -m1 -oE '(MISMATCH seed $(GLS_SEED) sector|seed $(GLS_SEED) cycle [0-9]+:) .*' $(GLS_PROBE_DIR)-$*/$(GLS_CASE).log \
	  | sed 's/^/$@: /' | grep . \
	  || { echo "$@: the changed netlist was not caught"; exit 1; }

.PHONY: gls-top gls-top-probe
