# -----------------------------------------------------------------------------
# tests.mk : common DSP module checks
# -----------------------------------------------------------------------------

BENCHES += common
common_TOP   := tb_common
common_FLIST :=
common_SRCS  := dv/common/tb_watchdog.sv dv/unit/common/tb_common.sv

TESTS += common_mul
common_mul_BENCH := common
common_mul_ARGS  := +case=mul

TESTS += common_sincos
common_sincos_BENCH := common
common_sincos_ARGS  := +case=sincos

TESTS += common_cordic
common_cordic_BENCH := common
common_cordic_ARGS  := +case=cordic
