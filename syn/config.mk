# -----------------------------------------------------------------------------
# config.mk : OpenROAD flow configuration, one unit or the whole block
# -----------------------------------------------------------------------------
# TG_TOP names the module, TG_FILES and TG_INCDIRS its sources and include
# folders, TG_MACROS the SRAM macros it holds (all set by syn/flow.mk).

# ============================================================================
# Design
# ============================================================================

export DESIGN_NAME           = $(TG_TOP)
export DESIGN_NICKNAME       = $(TG_TOP)
export PLATFORM              = ihp-sg13g2

export VERILOG_FILES         = $(TG_FILES)
export VERILOG_INCLUDE_DIRS  = $(TG_INCDIRS)
export VERILOG_DEFINES       = -DSYNTHESIS -DTG_IHP_SRAM
export SDC_FILE              = $(TG_ROOT)/syn/constraint.sdc

# ============================================================================
# Synthesis
# ============================================================================

export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc

# Flatten before mapping, because the half-band and AGC multipliers take
# constant or narrow operands through tg_mul ports and shrink only once the
# constants cross the module boundary (tg_front maps to 29,284 cells kept
# hierarchical and 14,456 flat).
export SYNTH_HIERARCHICAL    = 0

# ============================================================================
# Timing
# ============================================================================

export CORNERS               = slow fast
export HOLD_SLACK_MARGIN     = 0.2
export TNS_END_PERCENT       = 100

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION      ?= 35
export PLACE_DENSITY         ?= 0.60

# ============================================================================
# Fill
# ============================================================================

# Fill with filler cells only, because the decap cells break rule M1.b of
# the sign-off deck.
export USE_FILL              = 1
export FILL_CELLS            = sg13g2_fill_1 sg13g2_fill_2

# ============================================================================
# SRAM macros
# ============================================================================

SRAM_REF                     = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
TG_MACROS                    ?=
ifneq ($(strip $(TG_MACROS)),)
export ADDITIONAL_LEFS       = $(foreach m,$(TG_MACROS),$(SRAM_REF)/lef/$(m).lef)
export ADDITIONAL_GDS        = $(foreach m,$(TG_MACROS),$(SRAM_REF)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS  = $(foreach m,$(TG_MACROS),$(SRAM_REF)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS   = $(foreach m,$(TG_MACROS),$(SRAM_REF)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS  = $(foreach m,$(TG_MACROS),$(SRAM_REF)/lib/$(m)_fast_1p32V_m55C.lib)
export PDN_TCL               = $(TG_ROOT)/syn/pdn_macro.tcl
endif
