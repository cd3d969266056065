# -----------------------------------------------------------------------------
# tests.mk : plant and outside-model self-check
# -----------------------------------------------------------------------------

TB_COMMON_SRCS := dv/common/tb_pkg.sv dv/common/tb_apb_if.sv dv/common/tb_axis_if.sv \
                  dv/common/tb_bus_pkg.sv dv/common/tb_watchdog.sv
TB_PLANT_SRCS  := dv/plant/tb_plant_pkg.sv dv/plant/tb_pps.sv

BENCHES += plant
plant_TOP   := tb_plant
plant_FLIST :=
plant_SRCS  := $(TB_COMMON_SRCS) $(TB_PLANT_SRCS) dv/plant/tb_plant.sv

TESTS += plant_check
plant_check_BENCH   := plant
plant_check_ARGS    := +seed=5
plant_check_POST    := $(PYTHON) -m tgmodel.plant check --dir $$TEST_DIR
plant_check_TIMEOUT := 120
