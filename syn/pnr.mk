# ============================================================================
# pnr.mk : unit by unit layout through the stock flow
# ============================================================================

# Units laid out by make pnr, in this order. Each is synthesized alone at
# full size from the file list of PNR_BUILD.
PNR_UNITS     ?= azr_intake azr_lms azr_output azr_regs azr_buf_samples azr_sched

# Parts of the detector, LDPC decoder and outer decoder (doc/layout.rst,
# Section 2.1). The LDPC parts default to the two circulant slots of the
# large build, so the small build leaves them out.
PNR_UNITS     += azr_det_engine azr_outer
PNR_UNITS     += $(if $(filter large,$(PNR_BUILD)),azr_ldpc_ctrl azr_ldpc_cnu azr_ldpc_endpass \
                   azr_ldpc_runs azr_ldpc_preload azr_ldpc_ports azr_ldpc_bch)
PNR_UNITS     += $(if $(filter large,$(PNR_BUILD)),azr_ldpc_vnu azr_ldpc_cmem azr_ldpc_qstore_slice azr_ldpc_pmem)
PNR_UNITS     += azr_det_dispatch
# Other array units of the sector buffer
PNR_UNITS     += azr_buf_led azr_buf_lel azr_buf_data
PNR_BUILD     ?= large
NUM_CORES     ?= 2
PNR_TARGET    ?= finish
# The platform's dont-use cells, which the stock flow leaves out as well
PNR_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Folder, results and reports of one unit; the small build's folders are
# named apart so that both builds' results stay side by side
pnr_dir        = $(abspath $(BUILD))/pnr-$(if $(filter small,$(PNR_BUILD)),small-)$(1)
pnr_results    = $(call pnr_dir,$(1))/results/asap7/$(1)_$(PNR_BUILD)/base
pnr_reports    = $(call pnr_dir,$(1))/reports/asap7/$(1)_$(PNR_BUILD)/base

.PHONY: pnr
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	echo "make pnr ($(PNR_BUILD) build):"; \
	for unit in $(PNR_UNITS); do \
	  case " $$failed " in \
	    *" $$unit "*) echo "  FAIL $$unit" ;; \
	    *)            echo "  pass $$unit" ;; \
	  esac; \
	done; \
	test -z "$$failed" || { echo "make pnr: failing units:$$failed"; exit 1; }

# Synthesis, then the stock flow from the written netlist. The flow is told
# with -o that its own synthesis outputs are up to date, so it never runs
# synthesis of its own.
pnr-%:
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	for tool in $(TOOLS_PNR); do command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	rm -rf $(call pnr_dir,$*)
	mkdir -p $(call pnr_dir,$*)/synth $(call pnr_results,$*)
	DONT_USE_CELLS='$(PNR_DONT_USE)' SYNTH_SDC=syn/azr.sdc \
	  $(SYN_UNIT_RUN) $* rtl/azr_$(PNR_BUILD).f $(call pnr_dir,$*)/synth $(JOBS) \
	  $(SYNTH_LIBS) $(SYNTH_MACROS) > $(call pnr_dir,$*)/synth/synth.log 2>&1 \
	  || { tail -n 40 $(call pnr_dir,$*)/synth/synth.log; exit 1; }
	cp $(call pnr_dir,$*)/synth/$*.v $(call pnr_results,$*)/1_2_yosys.v
	cp syn/azr.sdc $(call pnr_results,$*)/1_2_yosys.sdc
	start=$$(date +%s); \
	cd $(call pnr_dir,$*) && env -u MAKEFLAGS -u MFLAGS make -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(call pnr_dir,$*) \
	  AZR_UNIT=$* \
	  AZR_BUILD=$(PNR_BUILD) \
	  SYNTH_NETLIST_FILES=$(call pnr_dir,$*)/synth/$*.v \
	  OPENROAD_EXE=$(PNR_OPENROAD) \
	  POST_DETAIL_ROUTE_TCL=$(PNR_ROUTE_TCL) \
	  NUM_CORES=$(NUM_CORES) \
	  -o $(call pnr_results,$*)/1_2_yosys.v \
	  -o $(call pnr_results,$*)/1_2_yosys.sdc \
	  $(PNR_TARGET) > $(call pnr_dir,$*)/flow.log 2>&1; \
	status=$$?; \
	echo "runtime_s $$(( $$(date +%s) - start ))" > $(call pnr_dir,$*)/runtime.rpt; \
	echo "flow_exit $$status" >> $(call pnr_dir,$*)/runtime.rpt; \
	test $$status -eq 0 || { tail -n 40 $(call pnr_dir,$*)/flow.log; exit 1; }
	$(MAKE) --no-print-directory pnr-check-$*

# Report check of one unit that has been laid out
pnr-check-%:
	python3 scripts/azr_pnr_check.py \
	  --unit $* \
	  --synth $(call pnr_dir,$*)/synth \
	  --reports $(call pnr_reports,$*) \
	  --runtime $(call pnr_dir,$*)/runtime.rpt
