# -----------------------------------------------------------------------------
# front_agc_block.ys : AGC block capture, miter from reset and matching
# -----------------------------------------------------------------------------

# original
read_slang -I gold/rtl/common gold/rtl/common/tg_pkg.sv gold/rtl/common/tg_mul.sv gold/rtl/front/tg_front_log2.sv gold/rtl/front/tg_front_agc.sv --top tg_front_agc
hierarchy -top tg_front_agc
proc
memory
flatten
rename tg_front_agc gold
design -stash gold

# planted fault
read_slang -I gate/rtl/common gate/rtl/common/tg_pkg.sv gate/rtl/common/tg_mul.sv gate/rtl/front/tg_front_log2.sv gate/rtl/front/tg_front_agc.sv --top tg_front_agc
hierarchy -top tg_front_agc
proc
memory
flatten
rename tg_front_agc gate
design -stash gate

# =============================================================================
# Miter from reset
# =============================================================================

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate front_agc_miter
hierarchy -top front_agc_miter

# The harness constrains the cut products to be equal for equal operands.
cutpoint front_agc_miter/t:$mul

# registers the harness compares
cd front_agc_miter
expose w:g*.square_valid_q w:g*.square_or_q w:g*.count_q w:g*.block_log2_q
expose w:g*.acc_q w:g*.or_count_q w:g*.block_valid_q w:g*.block_over_q
expose w:g*.u_log2.valid_q w:g*.power_valid w:g*.power_db_o w:g*.step_valid_q
expose w:g*.word_q w:g*.u_square.a_q w:g*.u_square.b_q w:g*.u_square.p_o
expose w:g*.block_sum_q w:g*.block_sum_log2_q w:g*.u_log2.sum_q
expose w:g*.u_log2.lead_q w:g*.u_log2.zero_q w:g*.u_log2.exp_base_q
expose w:g*.u_log2.frac_idx_q w:g*.u_log2.exp_q w:g*.u_log2.zero2_q
expose w:g*.u_log2.log_q w:g*.u_log2.zero3_q w:g*.u_log2.u_mul.a_q
expose w:g*.u_log2.u_mul.b_q w:g*.u_log2.zero_pipe_q w:g*.u_log2.u_mul.p_o
expose w:g*.err_q w:g*.u_err_mul.a_q w:g*.u_err_mul.b_q w:g*.u_err_mul.p_o
expose w:g*.quarter_q w:g*.u_gain_mul.a_q w:g*.u_gain_mul.b_q
expose w:g*.u_gain_mul.p_o w:g*.step_raw_q w:g*.step_q
cd
write_rtlil front_agc_block_miter.il

# k-induction, sby ends with a nonzero code unless the proof passes
exec -expect-return 0 -- sby -f front_agc_block.sby

# =============================================================================
# Register matching
# =============================================================================

design -reset
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# every register matched by name, except those that hold a block sum
equiv_make -blacklist front_agc_block.unmatched gold gate equiv
hierarchy -top equiv
async2sync

# each matched point from its combinational cone
equiv_simple

# The power output follows the unmatched block sum through seven registers,
# so the induction needs a depth of at least seven cycles.
equiv_induct -seq 8
equiv_status -assert
