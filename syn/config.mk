# ============================================================================
# config.mk : layout settings of azr_top on ASAP7
# ============================================================================

AZR_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
AZR_BUILD ?= large

# ============================================================================
# Design
# ============================================================================

export DESIGN_NAME     = azr_top
export DESIGN_NICKNAME = azr_$(AZR_BUILD)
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
