# -----------------------------------------------------------------------------
# flow.mk : synthesis, layout and gate-level check per unit
# -----------------------------------------------------------------------------

# ============================================================================
# Unit selection
# ============================================================================

PYTHON         ?= python3
FLOW_HOME      ?= /opt/orfs/flow
PDK_ROOT       ?= /opt/pdk
UNIT           ?= tg_front
UNIT_NAME      := $(patsubst tg_%,%,$(UNIT))

# lists other than rtl/<unit>/<unit>.f (tg_demod takes the log2 of tg_front,
# and the modules it does not use are dropped at elaboration)
tg_top_FLIST         := rtl/tg_top.f
tg_core_FLIST        := rtl/tg_backend.f
tg_chan_branch_FLIST := rtl/common/common.f rtl/chan/branch.f
tg_demod_FLIST       := rtl/common/common.f rtl/front/front.f rtl/demod/demod.f

UNIT_FLIST     ?= $(or $($(UNIT)_FLIST),rtl/common/common.f rtl/$(UNIT_NAME)/$(UNIT_NAME).f)
FLOW_DIR       ?= $(CURDIR)/build/flow/$(UNIT)
FLOW_CORES     ?= 2

# units holding SRAM macros
tg_acq_MACROS         := RM_IHPSG13_1P_4096x16_c3_bm_bist
tg_out_MACROS         := RM_IHPSG13_1P_2048x64_c2_bm_bist
tg_chan_MACROS        := RM_IHPSG13_1P_64x64_c2_bm_bist
tg_chan_branch_MACROS := $(tg_chan_MACROS)
tg_core_MACROS        := $(tg_acq_MACROS) $(tg_chan_MACROS)
tg_top_MACROS         := $(tg_acq_MACROS) $(tg_out_MACROS) $(tg_chan_MACROS)

# The lists are read only when a flow target runs, so other targets never
# depend on every unit's list being present.
flow_files      = $(shell $(PYTHON) syn/flist.py $(UNIT_FLIST))
flow_incdirs    = $(shell $(PYTHON) syn/flist.py --incdirs $(UNIT_FLIST))

FLOW_RESULTS    = $(FLOW_DIR)/results/ihp-sg13g2/$(UNIT)/base
FLOW_REPORTS    = $(FLOW_DIR)/reports/ihp-sg13g2/$(UNIT)/base
FLOW_LOGS       = $(FLOW_DIR)/logs/ihp-sg13g2/$(UNIT)/base
PLATFORM_LIB    = $(FLOW_HOME)/platforms/ihp-sg13g2/lib
SRAM_LIB        = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
STDCELL_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v \
                  $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v

FLOW_ENV = TG_TOP=$(UNIT) \
           TG_ROOT=$(CURDIR) \
           TG_FILES="$(flow_files)" \
           TG_INCDIRS="$(CURDIR)/rtl/common $(flow_incdirs)" \
           TG_MACROS="$($(UNIT)_MACROS)" \
           NUM_CORES=$(FLOW_CORES) \
           TMPDIR=/tmp \
           WORK_HOME=$(FLOW_DIR)

FLOW_MAKE = env $(FLOW_ENV) $(MAKE) --no-print-directory -C $(FLOW_DIR) \
            -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk

TIMING_ENV = TG_TOP=$(UNIT) \
             TG_SDC=$(CURDIR)/syn/constraint.sdc \
             TG_SLOW_LIBS="$(PLATFORM_LIB)/sg13g2_stdcell_slow_1p08V_125C.lib \
                           $(foreach m,$($(UNIT)_MACROS),$(SRAM_LIB)/$(m)_slow_1p08V_125C.lib)" \
             TG_FAST_LIBS="$(PLATFORM_LIB)/sg13g2_stdcell_fast_1p32V_m40C.lib \
                           $(foreach m,$($(UNIT)_MACROS),$(SRAM_LIB)/$(m)_fast_1p32V_m55C.lib)"

.PHONY: synth place pnr gls

# ============================================================================
# Synthesis
# ============================================================================

synth:
	@mkdir -p $(FLOW_DIR)
	$(FLOW_MAKE) synth
	env $(TIMING_ENV) TG_NETLIST=$(FLOW_RESULTS)/1_2_yosys.v TG_SUMMARY=$(FLOW_DIR)/synth_summary.txt \
	  sta -no_init -no_splash -exit syn/synth_timing.tcl > $(FLOW_DIR)/synth_timing.rpt 2>&1 \
	  || { tail -20 $(FLOW_DIR)/synth_timing.rpt; exit 1; }
	@$(PYTHON) syn/summary.py synth --flow-dir $(FLOW_DIR) --reports $(FLOW_REPORTS)

# ============================================================================
# Layout
# ============================================================================

# Floorplan, global placement, repair of high-fanout nets and detailed
# placement, then timing with ideal clocks and estimated wires.
PLACE_FIGURES = place_cells place_slow_setup_ws place_slow_hold_ws place_fast_setup_ws \
                place_fast_hold_ws

place: synth
	$(FLOW_MAKE) place
	env $(TIMING_ENV) TG_RESULTS=$(FLOW_RESULTS) TG_SUMMARY=$(FLOW_DIR)/place_summary.txt \
	  TG_PLATFORM_DIR=$(FLOW_HOME)/platforms/ihp-sg13g2 \
	  openroad -no_init -no_splash -threads $(FLOW_CORES) -exit syn/place_timing.tcl \
	  > $(FLOW_DIR)/place_timing.rpt 2>&1 || { tail -20 $(FLOW_DIR)/place_timing.rpt; exit 1; }
	@for figure in $(PLACE_FIGURES); do \
	  grep -q "^$$figure -\?[0-9]" $(FLOW_DIR)/place_summary.txt \
	    || { echo "place: $$figure missing from place_summary.txt"; exit 1; }; \
	done
	@cat $(FLOW_DIR)/place_summary.txt

pnr: synth
	$(FLOW_MAKE) finish
	env $(TIMING_ENV) TG_RESULTS=$(FLOW_RESULTS) TG_SUMMARY=$(FLOW_DIR)/layout_summary.txt \
	  openroad -no_init -no_splash -threads $(FLOW_CORES) -exit syn/layout_check.tcl \
	  > $(FLOW_DIR)/layout_timing.rpt 2>&1 || { tail -20 $(FLOW_DIR)/layout_timing.rpt; exit 1; }
	@$(PYTHON) syn/summary.py pnr --flow-dir $(FLOW_DIR) --reports $(FLOW_REPORTS) \
	  --logs $(FLOW_LOGS)

# ============================================================================
# Gate-level check
# ============================================================================

GLS_BENCH  = syn/gls/tb_gls_$(UNIT_NAME).sv
GLS_MODELS = $(wildcard syn/models/*.v)

gls: synth
	@test -f $(GLS_BENCH) || { echo "gls: no bench for $(UNIT)"; exit 1; }
	iverilog -g2012 -gno-specify -o $(FLOW_DIR)/gls.vvp -s tb_gls_$(UNIT_NAME) \
	  rtl/common/tg_pkg.sv $(GLS_BENCH) $(FLOW_RESULTS)/1_2_yosys.v $(GLS_MODELS) \
	  $(STDCELL_VERILOG) \
	  > $(FLOW_DIR)/gls_build.log 2>&1 || { cat $(FLOW_DIR)/gls_build.log; exit 1; }
	vvp -n $(FLOW_DIR)/gls.vvp | tee $(FLOW_DIR)/gls.log
	@grep -q "TEST PASSED" $(FLOW_DIR)/gls.log && ! grep -q "TEST FAILED" $(FLOW_DIR)/gls.log
include syn/hier.mk
