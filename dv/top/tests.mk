# -----------------------------------------------------------------------------
# tests.mk : top-level bench and its tests
# -----------------------------------------------------------------------------

BENCHES += top
top_TOP    := tb_top
top_FLIST  := rtl/tg_top.f
top_SRCS   := dv/common/tb_pkg.sv dv/common/tb_apb_if.sv dv/common/tb_axis_if.sv \
              dv/common/tb_bus_pkg.sv dv/common/tb_watchdog.sv dv/plant/tb_plant_pkg.sv \
              dv/plant/tb_pps.sv dv/top/tb_top.sv
top_VFLAGS := -MAKEFLAGS OPT_FAST=-O2 +incdir+dv/top

# APB, one PM channel through the VGA and ADC models, stalling sink, epoch
# step written before the first epoch, 30 ms up to the first detection
TESTS += top_smoke
top_smoke_BENCH   := top
top_smoke_ARGS    := +seed=2 +case=smoke +early_epochs=1 +run_ms=30
top_smoke_POST    := $(PYTHON) -m tgmodel.records top --dir $$TEST_DIR --no-track --first-look 1
top_smoke_TIMEOUT := 900

# the same for 120 ms from the reset epoch step, records in TRACK
LONG_TESTS += top_smoke_long
top_smoke_long_BENCH   := top
top_smoke_long_ARGS    := +seed=2 +case=smoke
top_smoke_long_POST    := $(PYTHON) -m tgmodel.records top --dir $$TEST_DIR
top_smoke_long_TIMEOUT := 900

# reset at 13 ms in mid-traffic, access in the first cycle after it, 36 ms
TESTS += top_reset
top_reset_BENCH   := top
top_reset_ARGS    := +seed=3 +case=reset +early_epochs=1 +reset_ms=13 +run_ms=36
top_reset_POST    := $(PYTHON) -m tgmodel.records top --dir $$TEST_DIR --no-track
top_reset_TIMEOUT := 900

# reset at 50 ms, 170 ms, records in TRACK after the reset
LONG_TESTS += top_reset_long
top_reset_long_BENCH   := top
top_reset_long_ARGS    := +seed=3 +case=reset
top_reset_long_POST    := $(PYTHON) -m tgmodel.records top --dir $$TEST_DIR
top_reset_long_TIMEOUT := 900

# first look of a use case 1 trial from the ADC port (seed 9, -238 kHz, beyond
# the recentre limit), 30 ms
TESTS += top_uc1
top_uc1_BENCH   := top
top_uc1_ARGS    := +seed=9 +case=uc1 +early_epochs=1 +run_ms=30
top_uc1_POST    := $(PYTHON) -m tgmodel.records top --dir $$TEST_DIR --no-track --first-look 4
top_uc1_TIMEOUT := 900

# one whole use case 1 trial (seed 7), ended 50 ms after the lock or at the
# 400 ms limit
LONG_TESTS += top_uc1_long
top_uc1_long_BENCH   := top
top_uc1_long_ARGS    := +seed=7 +case=uc1
top_uc1_long_POST    := $(PYTHON) -m tgmodel.records top --dir $$TEST_DIR --lock-within 0.4
top_uc1_long_TIMEOUT := 3600

# the trial of top_uc1_long on the trial bench, outside make test
.PHONY: top-uc1
top-uc1: $(BUILD)/trial/top/stamp
	@rm -rf $(BUILD)/tests/top_uc1 && mkdir -p $(BUILD)/tests/top_uc1
	$(BUILD)/trial/top/Vtb +verilator+rand+reset+2 +test_dir=$(CURDIR)/$(BUILD)/tests/top_uc1 \
	  +seed=7 +case=uc1 | tee $(BUILD)/tests/top_uc1/log
	$(PYTHON) -m tgmodel.records top --dir $(BUILD)/tests/top_uc1 --lock-within 0.4

# group delay of one carrier at 60.3 MHz and +245 kHz, 70 dB-Hz, from three
# records with the tone; the long form at 60 dB-Hz from eight records
TESTS += top_delay
top_delay_BENCH   := top
top_delay_ARGS    := +seed=11 +case=delay +chans=1 +doppler_sign=1 +level_db=0 +cn0_db=70 \
                     +settle_ms=0 +hold_ms=40
top_delay_POST    := $(PYTHON) -m tgmodel.records delay --dir $$TEST_DIR --records 3 --settle 2
top_delay_TIMEOUT := 1800

LONG_TESTS += top_delay_long
top_delay_long_BENCH   := top
top_delay_long_ARGS    := +seed=11 +case=delay +chans=1 +doppler_sign=1 +level_db=0 +hold_ms=110
top_delay_long_POST    := $(PYTHON) -m tgmodel.records delay --dir $$TEST_DIR
top_delay_long_TIMEOUT := 3600

# group delay of four carriers across the band, both Doppler signs and input
# levels 72 dB apart, outside make test; two runs at a time
DELAY_LEVELS := -36 36
DELAY_SIGNS  := 1 -1
DELAY_RUNS   := $(foreach l,$(DELAY_LEVELS),$(foreach s,$(DELAY_SIGNS),level$(l)_sign$(s)))

.PHONY: top-delay
top-delay: $(BUILD)/trial/top/stamp
	@rm -rf $(BUILD)/tests/top_delay_sweep && mkdir -p $(BUILD)/tests/top_delay_sweep
	@printf '%s\n' $(DELAY_RUNS) | xargs -P 2 -I{} sh -c '\
	  run={}; level=$${run#level}; level=$${level%_sign*}; sign=$${run#*_sign}; \
	  dir=$(CURDIR)/$(BUILD)/tests/top_delay_sweep/$$run; mkdir -p $$dir; \
	  $(BUILD)/trial/top/Vtb +verilator+rand+reset+2 +test_dir=$$dir +seed=12 +case=delay \
	    +level_db=$$level +doppler_sign=$$sign +hold_ms=160 > $$dir/log 2>&1; \
	  $(PYTHON) -m tgmodel.records delay --dir $$dir > $$dir/check.log 2>&1; \
	  echo "$$run: $$(tail -1 $$dir/log), $$(tail -1 $$dir/check.log)"'
	$(PYTHON) -m tgmodel.records delay-summary --points 16 \
	  $(addprefix $(BUILD)/tests/top_delay_sweep/,$(DELAY_RUNS))

# four spacecraft, two 3 kHz apart, lock within 2 s of one start, then live
# commits; equal powers and channel 1 3 dB stronger, outside make test
UC5_ARGS := +case=four +cn0_db=50 +max_cycles=300000000

.PHONY: top-uc5 top-uc5-imbalance
top-uc5: $(BUILD)/trial/top/stamp
	@rm -rf $(BUILD)/tests/top_uc5 && mkdir -p $(BUILD)/tests/top_uc5
	$(BUILD)/trial/top/Vtb +verilator+rand+reset+2 +test_dir=$(CURDIR)/$(BUILD)/tests/top_uc5 \
	  +seed=21 $(UC5_ARGS) +imbalance_db=0 | tee $(BUILD)/tests/top_uc5/log
	$(PYTHON) -m tgmodel.records four --dir $(BUILD)/tests/top_uc5 --lock-within 2.0

top-uc5-imbalance: $(BUILD)/trial/top/stamp
	@rm -rf $(BUILD)/tests/top_uc5_imbalance && mkdir -p $(BUILD)/tests/top_uc5_imbalance
	$(BUILD)/trial/top/Vtb +verilator+rand+reset+2 \
	  +test_dir=$(CURDIR)/$(BUILD)/tests/top_uc5_imbalance +seed=22 $(UC5_ARGS) +imbalance_db=3 \
	  | tee $(BUILD)/tests/top_uc5_imbalance/log
	$(PYTHON) -m tgmodel.records four --dir $(BUILD)/tests/top_uc5_imbalance --lock-within 2.0

# ============================================================================
# Live commits, output stalls and corner cases
# ============================================================================

TOPCASES := $(PYTHON) -m tgmodel.topcases

# mode commits PM to BPSK and back in TRACK, one epoch apart; the long form
# adds a tone-set commit and three epochs after it
TESTS += top_commit
top_commit_BENCH   := top
top_commit_ARGS    := +seed=32 +case=commits +quick=1 +tone_set=0
top_commit_POST    := $(TOPCASES) commits --dir $$TEST_DIR --least-pairs 2
top_commit_TIMEOUT := 1800

LONG_TESTS += top_commit_long
top_commit_long_BENCH   := top
top_commit_long_ARGS    := +seed=32 +case=commits +quick=1
top_commit_long_POST    := $(TOPCASES) commits --dir $$TEST_DIR
top_commit_long_TIMEOUT := 3600

# sink stalls of 5 ms and 15 ms at about 95 % of the largest record rate
TESTS += top_stall
top_stall_BENCH   := top
top_stall_ARGS    := +seed=31 +case=stall
top_stall_POST    := $(TOPCASES) stall --dir $$TEST_DIR
top_stall_TIMEOUT := 900

# tone index raised to 1.4 rad by a commit once locked, held for one sideband
# test under the new index; the long form raises it 20 ms after the lock and
# holds 45 ms
TESTS += top_index14
top_index14_BENCH   := top
top_index14_ARGS    := +seed=33 +case=corners +quick=1 +index_after_ms=0 +index_hold_ms=32
top_index14_POST    := $(TOPCASES) corners --dir $$TEST_DIR
top_index14_TIMEOUT := 1800

LONG_TESTS += top_index14_long
top_index14_long_BENCH   := top
top_index14_long_ARGS    := +seed=33 +case=corners +quick=1
top_index14_long_POST    := $(TOPCASES) corners --dir $$TEST_DIR
top_index14_long_TIMEOUT := 3600

# range from three tones with the uplink reference, 300 Hz loop, two settled
# records; the long form in the 100 Hz loop from four records
TESTS += top_range
top_range_BENCH   := top
top_range_ARGS    := +seed=34 +case=range +hold_ms=40 +cn0_db=66 +loop_bw=3
top_range_POST    := $(TOPCASES) range --dir $$TEST_DIR --least-records 2
top_range_TIMEOUT := 1800

LONG_TESTS += top_range_long
top_range_long_BENCH   := top
top_range_long_ARGS    := +seed=34 +case=range +hold_ms=120 +cn0_db=66
top_range_long_POST    := $(TOPCASES) range --dir $$TEST_DIR
top_range_long_TIMEOUT := 3600

# epoch schedule of the least step stopped and restarted 20 to 1,000 cycles
# after an epoch and at both edges of the restart rule, four channels on
# nominal word 0 with five tones and the chain, every record against the
# plant and the restart rule
TESTS += top_restart
top_restart_BENCH   := top
top_restart_ARGS    := +seed=35 +case=restart
top_restart_POST    := $(TOPCASES) restart --dir $$TEST_DIR
top_restart_TIMEOUT := 1800

# full runs outside make test: narrowing 300 Hz to 10 Hz, mode commits in
# TRACK and in COAST; index change, 30 dB AGC steps and clipping bursts;
# a longer range run
TOP_LIVE_RUNS := commits corners range

.PHONY: $(addprefix top-,$(TOP_LIVE_RUNS))
$(addprefix top-,$(TOP_LIVE_RUNS)): top-%: $(BUILD)/trial/top/stamp
	@rm -rf $(BUILD)/tests/top_$* && mkdir -p $(BUILD)/tests/top_$*
	$(BUILD)/trial/top/Vtb +verilator+rand+reset+2 +test_dir=$(CURDIR)/$(BUILD)/tests/top_$* \
	  +seed=41 +case=$* +hold_ms=300 $(if $(filter range,$*),+cn0_db=66) | tee $(BUILD)/tests/top_$*/log
	$(TOPCASES) $* --dir $(BUILD)/tests/top_$*

# signal levels from the ADC port to the branches at 35 and 60 dB-Hz, from the
# front and channel models, at the reset AGC target and 6 dB below it
.PHONY: chan-levels
chan-levels:
	$(PYTHON) -m tgmodel.chan levels --target -12 -18 --cn0 35 60
