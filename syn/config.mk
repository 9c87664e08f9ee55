# Wilberforce-NPU synthesis setup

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

# Run Yosys with the slang frontend
export SYNTH_HDL_FRONTEND = slang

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
