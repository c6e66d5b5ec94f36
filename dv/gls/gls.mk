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
GLS_CONTROL_azr_sched  := smp_sel cancel_tag stop_tag idle receiving held events alloc_tag
GLS_CONTROL_azr_lms    := taps
GLS_CONTROL_azr_det_engine := can_accept idle smp_req lel_req wr_req wr_last
GLS_CONTROL_azr_ldpc_runs := preload_start stop_request release_run end_start
GLS_CONTROL_azr_ldpc_preload := done
GLS_CONTROL_azr_ldpc_endpass := done
GLS_CONTROL_azr_ldpc_bch := done

GLS_UNITS      ?= $(EQ_UNITS)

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
gls-reset-routed: $(if $(EQ_ROUTED),$(addprefix gls-reset-routed-,$(EQ_ROUTED)),equiv-routed-none)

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

# Units whose netlist stands in for the RTL in azr_top. The other units stay
# RTL, on the simulation models of the macros.
GLS_TOP_UNITS  ?= azr_regs azr_intake azr_output azr_sched azr_lms azr_sector_buffer azr_outer
GLS_CASE       ?= smoke
GLS_SEED       ?= 1

# Type parameters that azr_top gives a unit
GLS_TYPES_azr_sched       := evt_t job_t job_done_t run_t run_done_t handoff_t
GLS_TYPES_azr_buf_samples := smp_wr_t smp_addr_t

GLS_TOP_DIR    := $(GLS_DIR)/top
GLS_TOP_LIST    = $(filter-out $(foreach unit,$(GLS_TOP_UNITS),rtl/$(unit).sv),$(shell cat $(EQ_LIST)))
GLS_TOP_GATES   = $(foreach unit,$(GLS_TOP_UNITS),$(GLS_TOP_DIR)/$(unit)_gates.v $(GLS_TOP_DIR)/$(unit)_wrapper.sv)

# The netlist's module is renamed, and a wrapper of the RTL's name delays its
# outputs.
$(GLS_TOP_DIR)/%_gates.v: $(EQ_DIR)/%/in/net.v
	mkdir -p $(@D)
	sed -E 's/^module $*\(/module $*_gates(/' $< > $@
	grep -q '^module $*_gates(' $@ || { echo "$@: module $* not renamed"; exit 1; }

$(GLS_TOP_DIR)/%_wrapper.sv: $(GLS_TOP_DIR)/%_gates.v dv/gls/azr_gls_gen.py
	python3 dv/gls/azr_gls_gen.py wrapper --netlist $< --top $* --gates $*_gates \
	  --type-params "$(GLS_TYPES_$*)" --out $@

# Folder, netlists and wrappers, units, label, further simulator options
define gls_case
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(1)
	start=$$(date +%s); status=0; \
	$(SIM_RUN) $(SIM_GATES) $(5) +define+AZR_SYNTH_MACROS $(GLS_LIBRARY) \
	  $(filter-out $(foreach unit,$(3),rtl/$(unit).sv),$(shell cat $(EQ_LIST))) $(2) \
	  -f dv/tb/azr_tb.f $(MODEL_DPI) -I dv/model $(SIM_TOP) azr_tb $(SIM_SEED) $(GLS_SEED) \
	  +case=dv/tests/cases/$(GLS_CASE).txt > $(1)/$(GLS_CASE).log 2>&1 || status=$$?; \
	verdict=$$(grep -m1 -E '^(PASS|FAIL)' $(1)/$(GLS_CASE).log || echo "no verdict"); \
	echo "$(4) $(GLS_CASE) with $(3): exit $$status, $$verdict, $$(( $$(date +%s) - start )) s" | tee $(1)/result.txt
endef

gls-top: $(GLS_TOP_GATES)
	$(call gls_case,$(GLS_TOP_DIR),$(GLS_TOP_GATES),$(GLS_TOP_UNITS),gls-top)
	grep -q ', PASS seed' $(GLS_TOP_DIR)/result.txt && grep -q 'exit 0,' $(GLS_TOP_DIR)/result.txt \
	  || { tail -n 30 $(GLS_TOP_DIR)/$(GLS_CASE).log; exit 1; }

# The azr_regs netlist of make equiv-probe, with one cell changed, in place of
# the RTL must make the testbench report a mismatch, or the case says nothing
# of the netlists. The run ends at the first error, and a build error is no
# such failure.
GLS_PROBE_DIR  := $(GLS_DIR)/top-probe

gls-top-probe: $(EQ_PROBE_DIR)/in/net.v dv/gls/azr_gls_gen.py
	mkdir -p $(GLS_PROBE_DIR)
	sed -E 's/^module azr_regs\(/module azr_regs_gates(/' $< > $(GLS_PROBE_DIR)/azr_regs_gates.v
	python3 dv/gls/azr_gls_gen.py wrapper --netlist $(GLS_PROBE_DIR)/azr_regs_gates.v --top azr_regs \
	  --gates azr_regs_gates --out $(GLS_PROBE_DIR)/azr_regs_wrapper.sv
	$(call gls_case,$(GLS_PROBE_DIR),$(GLS_PROBE_DIR)/azr_regs_gates.v $(GLS_PROBE_DIR)/azr_regs_wrapper.sv,azr_regs,gls-top-probe,$(SIM_STOP))
	! grep -q 'exit 0,' $(GLS_PROBE_DIR)/result.txt \
	  && grep -m1 -E 'seed $(GLS_SEED) cycle [0-9]+: ' $(GLS_PROBE_DIR)/$(GLS_CASE).log | sed 's/^.*seed/gls-top-probe: mismatch at seed/' \
	  || { echo "gls-top-probe: the changed netlist was not caught"; exit 1; }

.PHONY: gls-top gls-top-probe
