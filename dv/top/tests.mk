# -----------------------------------------------------------------------------
# tests.mk : top-level bench and its tests
# -----------------------------------------------------------------------------

BENCHES += top
top_TOP    := tb_top
top_FLIST  := rtl/tg_top.f
top_SRCS   := dv/common/tb_pkg.sv dv/common/tb_apb_if.sv dv/common/tb_axis_if.sv \
              dv/common/tb_bus_pkg.sv dv/common/tb_watchdog.sv dv/plant/tb_plant_pkg.sv \
              dv/plant/tb_pps.sv dv/top/tb_top.sv
top_VFLAGS := -CFLAGS -O2

# APB, one PM channel through the VGA and ADC models, stalling sink, 120 ms
TESTS += top_smoke
top_smoke_BENCH   := top
top_smoke_ARGS    := +seed=2 +case=smoke
top_smoke_POST    := $(PYTHON) -m tgmodel.records top --dir $$TEST_DIR
top_smoke_TIMEOUT := 900

# reset in mid-traffic, access in the first cycle after it, 170 ms
TESTS += top_reset
top_reset_BENCH   := top
top_reset_ARGS    := +seed=3 +case=reset
top_reset_POST    := $(PYTHON) -m tgmodel.records top --dir $$TEST_DIR
top_reset_TIMEOUT := 900

# one use case 1 trial from the ADC port, 450 ms, outside make test
.PHONY: top-uc1
top-uc1: $(BUILD)/bench/top/stamp
	@rm -rf $(BUILD)/tests/top_uc1 && mkdir -p $(BUILD)/tests/top_uc1
	$(BUILD)/bench/top/Vtb +verilator+rand+reset+2 +test_dir=$(CURDIR)/$(BUILD)/tests/top_uc1 \
	  +seed=7 +case=uc1 | tee $(BUILD)/tests/top_uc1/log
	$(PYTHON) -m tgmodel.records top --dir $(BUILD)/tests/top_uc1 --lock-within 0.4
