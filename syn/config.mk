# Wilberforce-NPU synthesis and layout setup

WF_TOP ?= wf_npu_top
export DESIGN_NAME = $(WF_TOP)
export DESIGN_NICKNAME = $(WF_TOP)
export PLATFORM = ihp-sg13g2

# Locate the repository from this file
WF_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
WF_ROOT ?= $(abspath $(WF_SYN_DIR)/..)

# Read the synthesis file list
WF_SOURCES := $(shell grep -v -e '^\s*$$' -e '^\s*[#+-]' $(WF_ROOT)/rtl/synth.f)
export VERILOG_FILES = $(addprefix $(WF_ROOT)/,$(WF_SOURCES))
export VERILOG_INCLUDE_DIRS = $(WF_ROOT)/rtl/include
export VERILOG_DEFINES = -D WF_ASIC
export SDC_FILE = $(WF_SYN_DIR)/constraint.sdc

# Synthesize with the Verilog frontend of Yosys, because slang gives every
# instance a module of its own and the 64 PEs would be mapped one by one.
export SYNTH_HDL_FRONTEND =
export SYNTH_HIERARCHICAL = 1

# Keep every module of the whole block and of the PE array, so that each
# distinct module is mapped once and ABC never sees more than one unit. A
# unit on its own is flattened by a size threshold that nothing reaches.
ifeq ($(filter $(WF_TOP),wf_npu_top wf_pe_array),)
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
endif

# Skip the generic ABC pass in the coarse script, because it turns the
# Kogge-Stone adders back into slow ripple chains.
export SYNTH_ARGS = -noabc

# Raise the memory limit to the two-entry weight buffer of wf_opf_wgt
# (2 x 2,560 bits), which Yosys infers as a memory and maps to flops. Every
# real RAM is a macro.
export SYNTH_MEMORY_MAX_BITS = 5120

# Add the scratchpad SRAM macros
WF_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
WF_SRAMS = RM_IHPSG13_1P_256x64_c2_bm_bist \
           RM_IHPSG13_1P_512x64_c2_bm_bist \
           RM_IHPSG13_1P_1024x64_c2_bm_bist \
           RM_IHPSG13_2P_64x32_c2

export ADDITIONAL_LEFS = $(foreach m,$(WF_SRAMS),$(WF_SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(WF_SRAMS),$(WF_SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(WF_SRAMS),$(WF_SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(WF_SRAMS),$(WF_SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(WF_SRAMS),$(WF_SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# Set up corners and repair margins
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.1

# Floorplan of a unit layout. The core stays above 100 um on a side for the
# power ring. Utilization and density are kept low because the PE's
# histogram logic crowds Metal2, and at 45% and 0.60 its detailed routing
# did not converge in the time of two runs.
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55

# Unit floorplans, chosen by the PNR_TOP of make pnr
SRAM_PDN = $(WF_SYN_DIR)/pdn_sram.tcl

# Shrink the array to 2 by 2 PEs for the units that at 8 by 8 are far past
# what routes in one run. The operand fetch cannot shrink this way, because
# its column rotation is written for 8 columns.
WF_SMALL_TOPS := wf_tenc wf_post

ifneq ($(filter $(PNR_TOP),$(WF_SMALL_TOPS)),)
export VERILOG_DEFINES += -D WF_PNR_SMALL
endif

ifeq ($(PNR_TOP),wf_dma)
# Four 703 x 75 um two-port macros, with 40 um halos for the pins on their lower edge
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 40 40
export PDN_TCL = $(SRAM_PDN)
# Skip the repair after global routing, where the incremental router stops on
# a heap underflow (GRT-0183) in this unit. Timing is repaired after CTS.
export SKIP_INCREMENTAL_REPAIR = 1
endif

ifeq ($(PNR_TOP),wf_spad)
# Twenty bank macros hold 3.0 mm2 of the 3.7 mm2, so the share counts mostly macros
export CORE_UTILIZATION = 45
export MACRO_PLACE_HALO = 40 40
export PDN_TCL = $(SRAM_PDN)
endif

# ---------------------------------------------------------------------------
# Radar chain (wf_rdr_*)

ifneq ($(filter wf_rdr_%,$(WF_TOP)),)

# Read the radar file list
WF_SOURCES := $(shell grep -v -e '^\s*$$' -e '^\s*[#+-]' $(WF_ROOT)/rtl/rdr/synth.f)
export VERILOG_INCLUDE_DIRS = $(WF_ROOT)/rtl/rdr/include $(WF_ROOT)/rtl/include

# Keep each unit of wf_rdr_top as a module and flatten everything inside it,
# so that the timing script can split the netlist by unit.
ifeq ($(WF_TOP),wf_rdr_top)
export SYNTH_KEEP_MODULES = wf_rdr_regs wf_rdr_seq wf_rdr_dma wf_rdr_win wf_rdr_fft \
                            wf_rdr_cube wf_rdr_pow wf_rdr_cfar wf_rdr_ang
endif

# Restore the default memory limit, because no radar array needs more
export SYNTH_MEMORY_MAX_BITS = 4096

# Add the radar SRAM macros
WF_SRAMS = RM_IHPSG13_1P_64x64_c2_bm_bist \
           RM_IHPSG13_1P_256x16_c2_bm_bist \
           RM_IHPSG13_1P_1024x32_c2_bm_bist \
           RM_IHPSG13_1P_4096x16_c3_bm_bist \
           RM_IHPSG13_2P_64x32_c2 \
           RM_IHPSG13_2P_256x16_c2_bm_bist \
           RM_IHPSG13_2P_256x32_c2_bm_bist
endif
