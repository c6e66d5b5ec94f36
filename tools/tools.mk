# ============================================================================
# tools.mk : commands of the simulator and synthesis front end
# ============================================================================

# Simulator: compile and run in one step, exit 1 on $error or assertion
SIM_RUN      = poppy sim
SIM_SEED     = --seed
SIM_TOP      = --top

# Simulator: module $(2) starts from a random two-state value drawn from
# seed $(1)
SIM_RANDOM   = --two-state=random:$(1) --two-state-module $(2)

# Simulator: end the run at its first error
SIM_STOP     = --stop-after-errors 1

# Synthesis read of the whole design for elab
SYN_LINT     = gatesyn lint --rules chip --no-latches --clock clk --reset rst_n
SYN_VERSION  = gatesyn --version
SIM_VERSION  = poppy --version

# Synthesis and timing reports: file list, folder, threads, Liberty files
SYN_RUN      = gatesyn tools/syn.tcl

# Presence of the tools above
TOOLS_NEEDED = poppy gatesyn

# Simulator elaboration only, used to tell a build error from a test failure
SIM_ELAB     = poppy elab

# Synthesis of one unit for layout: top module, file list, folder, threads,
# Liberty files
SYN_UNIT_RUN = gatesyn tools/syn_unit.tcl

# Router and timer that the stock layout flow runs as its OPENROAD_EXE
PNR_OPENROAD = /usr/local/bin/laypnr
TOOLS_PNR    = gatesyn laypnr

# Router: timing repair on the routed and extracted unit, run by the flow
# after detailed routing
PNR_ROUTE_TCL = $(CURDIR)/tools/pnr_route.tcl

# Simulator: load DPI functions from the shared library $(1), named without
# its .so suffix
SIM_DPI_LIB  = -sv_lib $(1)
