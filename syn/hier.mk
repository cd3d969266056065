# -----------------------------------------------------------------------------
# hier.mk : full-size synthesis from the units' own netlists
# -----------------------------------------------------------------------------

# make synth-hier synthesizes every unit alone, then tg_top with the units as
# black boxes, joins the netlists and times the whole at both corners. The flat
# synthesis of tg_top did not leave the mapping within three hours, while each
# unit maps in minutes.
HIER_UNITS := tg_front tg_chan tg_acq tg_cloop tg_sup tg_demod tg_rng tg_meas tg_csr tg_out
HIER_DIR   ?= $(CURDIR)/build/flow/hier
HIER_GLUE  := $(HIER_DIR)/glue
HIER_NET   := $(HIER_DIR)/tg_top.v

hier_bits_tg_acq := SYNTH_MEMORY_MAX_BITS=65536
hier_bits_tg_sup := SYNTH_MEMORY_MAX_BITS=65536
hier_bits_tg_top := SYNTH_MEMORY_MAX_BITS=65536

.PHONY: synth-hier

$(HIER_DIR)/%/stamp:
	@mkdir -p $(dir $@)
	$(MAKE) --no-print-directory synth UNIT=$* FLOW_DIR=$(HIER_DIR)/$* FLOW_CORES=1 $(hier_bits_$*)
	@touch $@

# The glue keeps the ports of the units as the same flattened bit vectors that
# the unit runs write, because both come from the same front end. Only the
# netlist is made, because the flow's database step cannot read the parameter
# lists that the black-box instances carry.
$(HIER_GLUE)/stamp:
	@mkdir -p $(HIER_GLUE)
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) hier-glue UNIT=tg_top FLOW_DIR=$(HIER_GLUE) \
	  FLOW_CORES=1 $(hier_bits_tg_top)
	@touch $@

.PHONY: hier-glue
hier-glue:
	@mkdir -p $(FLOW_DIR)
	$(FLOW_MAKE) $(FLOW_RESULTS)/1_2_yosys.v SYNTH_BLACKBOXES="$(HIER_UNITS)" SYNTH_INSBUF=0

synth-hier: UNIT = tg_top
synth-hier: $(foreach u,$(HIER_UNITS),$(HIER_DIR)/$(u)/stamp) $(HIER_GLUE)/stamp
	$(PYTHON) syn/hier_join.py --top tg_top --out $(HIER_NET) \
	  --glue $(HIER_GLUE)/results/ihp-sg13g2/tg_top/base/1_2_yosys.v \
	  $(foreach u,$(HIER_UNITS),--unit $(u)=$(HIER_DIR)/$(u)/results/ihp-sg13g2/$(u)/base/1_2_yosys.v)
	env $(TIMING_ENV) TG_NETLIST=$(HIER_NET) TG_SUMMARY=$(HIER_DIR)/synth_summary.txt \
	  sta -no_init -no_splash -exit syn/synth_timing.tcl > $(HIER_DIR)/synth_timing.rpt 2>&1 \
	  || { tail -20 $(HIER_DIR)/synth_timing.rpt; exit 1; }
	$(PYTHON) syn/hier_join.py --summary $(HIER_DIR) --top tg_top \
	  --glue-reports $(HIER_GLUE)/reports/ihp-sg13g2/tg_top/base \
	  $(foreach u,$(HIER_UNITS),--unit $(u)=$(HIER_DIR)/$(u)/reports/ihp-sg13g2/$(u)/base)
