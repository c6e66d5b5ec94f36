# ============================================================================
# equiv.mk : unit synthesis and equivalence proofs
# ============================================================================

include tools/equiv.mk

# ============================================================================
# Settings
# ============================================================================

EQ_BUILD   ?= $(PNR_BUILD)
EQ_DIR     := $(BUILD)/equiv-$(EQ_BUILD)
EQ_LIST    := rtl/azr_$(EQ_BUILD).f
EQ_DEFINES := +define+AZR_SYNTH_MACROS
EQ_LIBS     = $(SYNTH_LIBS) $(SYNTH_MACROS)

# Threads of each synthesis and proof. Make runs JOBS of them at once.
EQ_THREADS ?= 1

# Wall-clock budget of one proof in seconds. A proof that runs out of it
# ends without an answer and fails. EQ_WALL_<unit> gives one unit a budget
# of its own (doc/signoff.rst, Section 1.1).
EQ_WALL    ?= 1800
eq_wall     = $(or $(EQ_WALL_$(1)),$(EQ_WALL))

# The outer decoder's synthesized netlist took 1,169 s and, in an earlier
# run, 1,415 s of the 1,800 s on a loaded machine, which leaves too little
# margin for a slower run.
EQ_WALL_azr_outer ?= 3600

# Units proved one by one, each synthesized alone from the build's file
# list: those of make pnr, then the whole sector buffer, whose array units
# make pnr lays out one by one. The large build lays out the Q store by its
# slice, while the gate-level top case takes the netlist of the whole store.
EQ_UNITS   ?= $(PNR_UNITS) azr_sector_buffer \
              $(if $(filter large,$(EQ_BUILD)),azr_ldpc_qstore)

# Routed netlists: the final netlist of each unit that make pnr has laid out
# in this build folder
routed_netlist = $(call pnr_results,$(1))/6_final.v
EQ_ROUTED  ?= $(strip $(foreach unit,$(PNR_UNITS),$(if $(wildcard $(call routed_netlist,$(unit))),$(unit))))

EQ_RTL      = $(shell grep -v '^+' $(EQ_LIST))

# ============================================================================
# Unit netlists and references
# ============================================================================

# The checker runs in the unit's folder and reads its inputs from in/
$(EQ_DIR)/%/in/net.v: $(EQ_LIST) $(EQ_RTL) syn/azr.sdc
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(EQ_DIR)/$*/in/stages $@
	mkdir -p $(EQ_DIR)/$*/in
	start=$$(date +%s); \
	$(call EQ_SYNTH,$*,$@,$(EQ_DIR)/$*/in/stages,$(EQ_LIST),$(EQ_LIBS),syn/azr.sdc,$(EQ_DEFINES)) \
	  > $(EQ_DIR)/$*/synth.log 2>&1 || { tail -n 30 $(EQ_DIR)/$*/synth.log; exit 1; }; \
	echo "$$(( $$(date +%s) - start ))" > $(EQ_DIR)/$*/synth.seconds

$(EQ_DIR)/%/in/ref.v: $(EQ_LIST) $(EQ_RTL)
	mkdir -p $(EQ_DIR)/$*/in
	$(call EQ_REF,$*,$@,$(EQ_LIST),$(EQ_LIBS),$(EQ_DEFINES)) > $(EQ_DIR)/$*/ref.log 2>&1 \
	  || { tail -n 30 $(EQ_DIR)/$*/ref.log; exit 1; }

# ============================================================================
# Proofs
# ============================================================================

# Folder, candidate netlist below it, top module, label.
# Where the reference leaves a value open (EQ_OPEN), that value may be any
# that serves in the proof, and the result line says so.
define eq_prove
	rm -f $(1)/report.json $(1)/checker.log
	$(call EQ_JOB,$(1)/job.yaml,in/ref.v,$(2),$(3),$(EQ_LIBS),in/stages,$(call eq_wall,$(3)),$$(grep -qE '$(EQ_OPEN)' $(1)/in/ref.v.findings && echo dont_care || echo free))
	cd $(1) && start=$$(date +%s); status=0; \
	$(EQ_RUN) job.yaml > run.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	open=$$(grep -cE '$(EQ_OPEN)' in/ref.v.findings || true); \
	verdict=$$(grep -h -m1 -o '$(EQ_VERDICT).*' run.log | cut -c1-80 || true); \
	echo "$(4): exit $$status, $$seconds s of $(call eq_wall,$(3)) s, $$open open values in the reference, $${verdict:-no verdict}" | tee result.txt; \
	test $$status = 0
endef

equiv: $(addprefix equiv-,$(EQ_UNITS))

equiv-%: $(EQ_DIR)/%/in/net.v $(EQ_DIR)/%/in/ref.v
	$(call eq_prove,$(EQ_DIR)/$*,in/net.v,$*,equiv $* synthesized)

# A routed netlist is copied next to the reference and proved in its own
# folder, with the hints of the synthesis that was laid out.
equiv-routed: $(if $(EQ_ROUTED),$(addprefix equiv-routed-,$(EQ_ROUTED)),equiv-routed-none)

equiv-routed-none:
	echo "equiv-routed: no unit laid out in $(BUILD), run make pnr first"
	exit 1

equiv-routed-%: $(EQ_DIR)/%/in/ref.v
	test -s "$(call routed_netlist,$*)" || { echo "equiv-routed-$*: no routed netlist, run make pnr-$* first"; exit 1; }
	test -d $(call layout_stages,$*) || $(MAKE) --no-print-directory equiv-layout-stages-$*
	mkdir -p $(EQ_DIR)/routed-$*/in
	rm -rf $(EQ_DIR)/routed-$*/in/stages
	cp -r $(or $(wildcard $(call layout_stages,$*)),$(EQ_DIR)/routed-$*/synth/stages) $(EQ_DIR)/routed-$*/in/
	cp $(EQ_DIR)/$*/in/ref.v $(EQ_DIR)/$*/in/ref.v.boxes $(EQ_DIR)/$*/in/ref.v.findings $(EQ_DIR)/routed-$*/in/
	cp $(call routed_netlist,$*) $(EQ_DIR)/routed-$*/in/routed.v
	$(call eq_prove,$(EQ_DIR)/routed-$*,in/routed.v,$*,equiv $* routed)

# Stages of the synthesis that a unit was laid out from
layout_stages = $(call pnr_dir,$(1))/synth/stages

# A layout whose synthesis kept no stages gets them from a second run of the
# same synthesis. That run must write the netlist that was laid out, byte for
# byte, so that the hints describe the netlist under proof. A run that did is
# kept until the layout changes.
equiv-layout-stages-%:
	test -s "$(call pnr_results,$*)/1_2_yosys.v" || { echo "equiv-layout-stages-$*: no layout of $* in $(BUILD)"; exit 1; }
	if cmp -s $(EQ_DIR)/routed-$*/synth/$*.v $(call pnr_results,$*)/1_2_yosys.v \
	  && test -s $(EQ_DIR)/routed-$*/synth/stages/hints.lec; then \
	  echo "equiv-layout-stages-$*: stages of the laid-out netlist are up to date"; \
	else \
	  rm -rf $(EQ_DIR)/routed-$*/synth; \
	  mkdir -p $(EQ_DIR)/routed-$*/synth; \
	  DONT_USE_CELLS='$(PNR_DONT_USE)' SYNTH_SDC=syn/azr.sdc \
	    $(SYN_UNIT_RUN) $* rtl/azr_$(PNR_BUILD).f $(EQ_DIR)/routed-$*/synth $(EQ_THREADS) \
	    $(SYNTH_LIBS) $(SYNTH_MACROS) > $(EQ_DIR)/routed-$*/synth/synth.log 2>&1 \
	    || { tail -n 30 $(EQ_DIR)/routed-$*/synth/synth.log; exit 1; }; \
	  cmp -s $(EQ_DIR)/routed-$*/synth/$*.v $(call pnr_results,$*)/1_2_yosys.v \
	    || { echo "equiv-layout-stages-$*: synthesis did not give the netlist that was laid out"; exit 1; }; \
	fi

# ============================================================================
# Probe of the checker
# ============================================================================

# A copy of the azr_regs netlist with its first NOR2 cell made an OR2 must be
# found not equal. Only exit 1 passes this probe. make gls-top-probe runs the
# same copy.
EQ_PROBE_DIR := $(EQ_DIR)/probe

$(EQ_PROBE_DIR)/in/net.v: $(EQ_DIR)/azr_regs/in/net.v
	mkdir -p $(@D)
	awk '!done && /^  NOR2xp33_ASAP7_75t_R / { sub(/NOR2xp33_ASAP7_75t_R/, "OR2x2_ASAP7_75t_R"); done = 1 } \
	  { print } END { exit !done }' $< > $@ || { rm -f $@; echo "$@: no NOR2 cell to change"; exit 1; }

equiv-probe: $(EQ_PROBE_DIR)/in/net.v $(EQ_DIR)/azr_regs/in/ref.v
	rm -rf $(EQ_PROBE_DIR)/in/stages
	cp -r $(EQ_DIR)/azr_regs/in/stages $(EQ_DIR)/azr_regs/in/ref.v $(EQ_DIR)/azr_regs/in/ref.v.boxes \
	  $(EQ_DIR)/azr_regs/in/ref.v.findings $(EQ_PROBE_DIR)/in/
	$(call eq_prove,$(EQ_PROBE_DIR),in/net.v,azr_regs,equiv-probe azr_regs with one cell changed) \
	  && { echo "equiv-probe: the changed netlist was proved equal"; exit 1; } \
	  || grep -q 'exit 1,' result.txt

.PHONY: equiv equiv-routed equiv-routed-none equiv-probe
