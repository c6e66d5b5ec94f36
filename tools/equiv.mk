# ============================================================================
# equiv.mk : commands of unit synthesis, equivalence and gate level
# ============================================================================

# Synthesis of one unit with its inner stages kept for the checker.
# Arguments: top module, netlist, stages folder, file list, Liberty files
# (macros last), SDC file, defines as +define+NAME words.
EQ_SYNTH     = gatesyn --top $(1) $(addprefix --lib ,$(5)) --sdc $(6) --same-polarity \
               --threads $(EQ_THREADS) --stages $(3) $(7) -f $(4) -o $(2)

# Reference of the RTL for the checker, with its findings beside it.
# Arguments: top module, reference file, file list, Liberty files, defines.
EQ_REF       = gatesyn ref --top $(1) $(addprefix --lib ,$(4)) $(5) -f $(3) -o $(2) --findings $(2).findings

# Job file of one proof. Arguments: job file, reference, candidate netlist,
# top module, Liberty files, stages folder, wall-clock budget in seconds,
# treatment of an x of the reference (free or dont_care). Every path is relative to the folder of the job, the
# netlists one folder below it.
define EQ_JOB
	{ echo "input_paths:"; \
	  echo "  - ['$(2)', '$(2).boxes']"; \
	  echo "  - ['$(3)', '$(2).boxes']"; \
	  echo "verilog_design1_top: '$(4)'"; \
	  echo "verilog_design2_top: '$(4)'"; \
	  echo "liberty_files: [$(call eq_list,$(5))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(8)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['$(6)']"; \
	  echo "budget_wall_s: $(7)"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: checker.log"; } > $(1)
endef

# Quoted YAML list of words
eq_comma     := ,
eq_space     := $(subst ,, )
eq_list       = $(subst $(eq_space),$(eq_comma)$(eq_space),$(strip $(foreach item,$(1),'$(item)')))

# The checker reads the job in the current folder and exits 0 only when the
# two designs are proved equal.
EQ_RUN       = eqcheck --config
EQ_VERSION   = eqcheck --version

# Line of the checker's log that gives its verdict
EQ_VERDICT   = Verdict:

# Kinds of finding in a reference that leave a value open: reads past the
# end of an array, undriven nets and case statements marked full or parallel
EQ_OPEN      = ^(x|undriven|full_case|parallel_case)[[:space:]]

# Simulator options of a gate netlist: cell timing paths and checks off, and
# a time unit for the netlist, which sets none
SIM_GATES    = -nospecify --timescale 1ns/1ps

# Simulator: files whose modules are library cells, never tops
SIM_LIBRARY  = $(foreach file,$(1),-v $(file))
