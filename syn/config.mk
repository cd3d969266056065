# -----------------------------------------------------------------------------
# config.mk : OpenROAD flow configuration, one unit or the whole block
# -----------------------------------------------------------------------------
# TG_TOP names the module, TG_FILES its source files (set by the Makefile).

export DESIGN_NAME          = $(TG_TOP)
export DESIGN_NICKNAME      = $(TG_TOP)
export PLATFORM             = ihp-sg13g2

export VERILOG_FILES        = $(TG_FILES)
export VERILOG_INCLUDE_DIRS = $(TG_ROOT)/rtl/common
export VERILOG_DEFINES      = -DSYNTHESIS -DTG_IHP_SRAM
export SDC_FILE             = $(TG_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export SYNTH_HIERARCHICAL   = 1
export OPENROAD_HIERARCHICAL = 1

export CORNERS              = slow fast
export HOLD_SLACK_MARGIN    = 0.2
export CORE_UTILIZATION     ?= 35
export PLACE_DENSITY        ?= 0.60
export USE_FILL             = 1

# SRAM macros for the units that hold them
SRAM_REF                    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
TG_MACROS                   ?=
ifneq ($(strip $(TG_MACROS)),)
export ADDITIONAL_LEFS      = $(foreach m,$(TG_MACROS),$(SRAM_REF)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(TG_MACROS),$(SRAM_REF)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(TG_MACROS),$(SRAM_REF)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(TG_MACROS),$(SRAM_REF)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(TG_MACROS),$(SRAM_REF)/lib/$(m)_fast_1p32V_m55C.lib)
endif
