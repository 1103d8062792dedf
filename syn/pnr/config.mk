export PLATFORM = ihp-sg13g2

export PNR_BLOCK ?= bz_latency_buffer
export DESIGN_NAME = $(PNR_BLOCK)
export DESIGN_NICKNAME = $(PNR_BLOCK)

repository := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# a block still on a branch can be read from a checkout of that branch
export PNR_SOURCE ?= $(repository)
rtl_files := $(shell sed -e 's/\#.*//' -e '/^-f/d' $(PNR_SOURCE)/rtl/common.f $(PNR_SOURCE)/rtl/bz_top.f)

export VERILOG_FILES = $(addprefix $(PNR_SOURCE)/,$(rtl_files))
export SDC_FILE = $(repository)/syn/pnr/bz_block.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# sram macros of bz_ram_1p
sram_dir = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
sram_macros = RM_IHPSG13_1P_256x16_c2_bm_bist \
              RM_IHPSG13_1P_256x32_c2_bm_bist \
              RM_IHPSG13_1P_256x48_c2_bm_bist \
              RM_IHPSG13_1P_256x64_c2_bm_bist \
              RM_IHPSG13_1P_4096x8_c3_bm_bist \
              RM_IHPSG13_1P_4096x16_c3_bm_bist

export ADDITIONAL_LEFS = $(foreach macro,$(sram_macros),$(sram_dir)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(sram_macros),$(sram_dir)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(sram_macros),$(sram_dir)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(sram_macros),$(sram_dir)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(sram_macros),$(sram_dir)/lib/$(macro)_fast_1p32V_m55C.lib)

export CORNERS = slow fast
# Repaired to 0.2 ns, the worst hold slack at the fast corner came out at 0.171 ns after
# routing for the watchdog and at 0.194 ns for the best-choice unit, so their repair aims
# at 0.3 ns.
ifneq ($(filter bz_watchdog bz_best_choice,$(PNR_BLOCK)),)
export HOLD_SLACK_MARGIN = 0.3
else
export HOLD_SLACK_MARGIN = 0.2
endif
export PDN_TCL = $(repository)/syn/pnr/pdn.tcl

# floorplans
# The latency buffer holds 12 macros of 784 x 119 um, 4 of 237 x 119 um and one of
# 417 x 119 um, about 1.3 mm2, in four facing pairs of rows with a 140 um channel each.
# The halo is applied by buffer_macros.tcl as a placement blockage.
ifeq ($(PNR_BLOCK),bz_latency_buffer)
export DIE_AREA = 0 0 1770 1632
export CORE_AREA = 20 20 1750 1612
export PLACE_DENSITY = 0.30
export MACRO_PLACE_HALO = 10 10
export MACRO_PLACEMENT_TCL = $(repository)/syn/pnr/buffer_macros.tcl
# Repair slew and capacitance with a margin. Without it the routed bank controls and
# macro outputs came out a little past the limits that the estimated wires met.
export SLEW_MARGIN = 20
export CAP_MARGIN = 20
else ifneq ($(filter bz_dec_dense_group bz_conv_filter bz_score_hist,$(PNR_BLOCK)),)
# The 64 row-select AND-OR trees of the decoder's dense group each read all four rows of
# the 256-word bank, and at 45 % utilization detailed routing left tens of thousands of
# violations between the bank and the multipliers, so this block is placed more sparsely.
# The stride selects in front of the 36 multipliers of a convolution filter unit did the
# same, so it is placed at the same utilization. The score histogram's 66 flop words feed
# the update's word select and one decoder per frozen word, and it is placed at the same
# utilization too. There its first detailed routing pass left about 20,000 Metal2
# violations, which the router cleared in five passes.
export CORE_UTILIZATION = 30
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.45
else
export CORE_UTILIZATION = 45
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.60
endif

export POST_FINAL_REPORT_TCL = $(repository)/syn/pnr/corner_report.tcl
