# ============================================================================
# config.mk : layout settings of Azumaya-RDC units on ASAP7
# ============================================================================

AZR_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
AZR_BUILD ?= large
AZR_UNIT  ?= azr_top

# ============================================================================
# Design
# ============================================================================

export DESIGN_NAME     = $(AZR_UNIT)
export DESIGN_NICKNAME = $(AZR_UNIT)_$(AZR_BUILD)
export PLATFORM        = asap7

export VERILOG_FILES   = $(addprefix $(AZR_ROOT)/,$(filter rtl/%.sv,$(file < $(AZR_ROOT)/rtl/azr_$(AZR_BUILD).f)))
export VERILOG_DEFINES = -D AZR_SYNTH_MACROS $(if $(filter small,$(AZR_BUILD)),-D AZR_SMALL)
export SDC_FILE        = $(AZR_ROOT)/syn/azr.sdc

# ============================================================================
# Macros
# ============================================================================

# Every macro that azr_ram_sp and azr_ram_2p can place under AZR_SYNTH_MACROS
AZR_MACROS = fakeram7_256x256 \
             fakeram_256x128 \
             fakeram_256x64 \
             fakeram7_256x32 \
             fakeram7_2048x39 \
             fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach macro,$(AZR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(AZR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO = 2 2

# ============================================================================
# Corners
# ============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY    ?= 0.60

# Units with macros leave room for the macro halos and the buffer trees on
# their address and data pins.
AZR_MACRO_UNITS := azr_sector_buffer azr_buf_samples azr_buf_led azr_buf_lel azr_buf_data \
                   azr_ldpc_cmem azr_ldpc_qstore_slice azr_ldpc_pmem
ifneq ($(filter $(AZR_MACRO_UNITS),$(AZR_UNIT)),)
export CORE_UTILIZATION = 40
endif

# Parts of the LDPC decoder with a port on every lane need the perimeter of
# a larger die for their pins, not the area for their cells. At 50 % the
# pins of the check nodes need twice the perimeter that the die has.
ifeq ($(AZR_UNIT),azr_ldpc_cnu)
export CORE_UTILIZATION = 12
endif
ifeq ($(AZR_UNIT),azr_ldpc_endpass)
export CORE_UTILIZATION = 19
endif

# Units whose port bits would need a die several hundred micrometres wide at
# the default pin spacing put their pins on two layers each way, one track
# apart. The large die's clock tree delayed every register by about 700 ps
# in the variable nodes, more than hold repair could make up on the paths
# from the inputs.
AZR_DENSE_PIN_UNITS := azr_ldpc_vnu azr_ldpc_ports
ifneq ($(filter $(AZR_DENSE_PIN_UNITS),$(AZR_UNIT)),)
export IO_PLACER_H      = M4 M6
export IO_PLACER_V      = M5 M7
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
endif

# The 21,531 port bits of the variable nodes fit on a die of 277 um.
ifeq ($(AZR_UNIT),azr_ldpc_vnu)
export CORE_UTILIZATION     = 20

# The clock tree is built of the strong buffers alone, with up to 64
# registers a leaf, which takes two levels off the tree and about 5,000
# buffers off hold repair.
export CTS_BUF_LIST         = BUFx12f_ASAP7_75t_R BUFx16f_ASAP7_75t_R BUFx24_ASAP7_75t_R
export CTS_CLUSTER_SIZE     = 64
export CTS_CLUSTER_DIAMETER = 60
endif

# The preload passes each Le_det word to a posterior write port, so its 4,384
# pins set a die many times the area of its cells.
ifeq ($(AZR_UNIT),azr_ldpc_preload)
export CORE_UTILIZATION = 1.5
endif

# The 25,840 port bits of the LDPC port selection, on 1,290 um^2 of cells,
# fit on a die of about 300 um.
ifeq ($(AZR_UNIT),azr_ldpc_ports)
export CORE_UTILIZATION = 1.4
endif

# The detector's dispatch takes the Le_det writes of every engine, 12,207
# port bits of the large build on 1,486 um^2 of cells, so its die is sized
# for the pins and not for the cells.
ifeq ($(AZR_UNIT),azr_det_dispatch)
export CORE_UTILIZATION = 1
endif

# ============================================================================
# Timing repair and stage hooks
# ============================================================================

export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN  = 10

# Detailed routing took 14 ps of hold from one end of the Le_det arrays'
# wide response, whose macros take the clock about 260 ps before the
# register, and the flow repairs hold only up to global routing. That unit
# repairs with a wider margin, which tightens and never relaxes its check.
ifeq ($(AZR_UNIT),azr_buf_led)
export HOLD_SLACK_MARGIN  = 30
endif

# The stage after detailed routing does not keep the flow's own margins, so
# its repair reads them under names of the unit's own
export AZR_SETUP_MARGIN = $(SETUP_SLACK_MARGIN)
export AZR_HOLD_MARGIN  = $(HOLD_SLACK_MARGIN)

# Recovery and removal from rst_n are timed from clock tree synthesis on
export PRE_CTS_TCL           = $(AZR_ROOT)/syn/pnr_reset.tcl
export POST_CTS_TCL          = $(AZR_ROOT)/syn/pnr_hold.tcl
export POST_FINAL_REPORT_TCL = $(AZR_ROOT)/syn/pnr_report.tcl
