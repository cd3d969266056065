// -----------------------------------------------------------------------------
// tb_front_agc_block.sv : formal harness for the AGC block capture fault
// -----------------------------------------------------------------------------

module tb_front_agc_block (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [13:0] sample_i,
    input logic        or_i,
    input logic        valid_i,
    input logic [70:0] cfg_i
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  // reset is asserted in the first cycle and free after it
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // Both copies
  // ===========================================================================

  logic [ 1:0] gold_square_valid_q;
  logic [ 1:0] gate_square_valid_q;
  logic [ 1:0] gold_square_or_q;
  logic [ 1:0] gate_square_or_q;
  logic [19:0] gold_count_q;
  logic [19:0] gate_count_q;
  logic [ 4:0] gold_block_log2_q;
  logic [ 4:0] gate_block_log2_q;
  logic [46:0] gold_acc_q;
  logic [46:0] gate_acc_q;
  logic [20:0] gold_or_count_q;
  logic [20:0] gate_or_count_q;
  logic         gold_block_valid_q;
  logic         gate_block_valid_q;
  logic         gold_block_over_q;
  logic         gate_block_over_q;
  logic [ 4:0] gold_log2_valid_q;
  logic [ 4:0] gate_log2_valid_q;
  logic         gold_power_valid;
  logic         gate_power_valid;
  logic [15:0] gold_power_db_o;
  logic [15:0] gate_power_db_o;
  logic [ 7:0] gold_step_valid_q;
  logic [ 7:0] gate_step_valid_q;
  logic [11:0] gold_word_q;
  logic [11:0] gate_word_q;
  logic [13:0] gold_square_a_q;
  logic [13:0] gate_square_a_q;
  logic [13:0] gold_square_b_q;
  logic [13:0] gate_square_b_q;
  logic [27:0] gold_square_p_o;
  logic [27:0] gate_square_p_o;
  logic [46:0] gold_block_sum_q;
  logic [46:0] gate_block_sum_q;
  logic [ 4:0] gold_block_sum_log2_q;
  logic [ 4:0] gate_block_sum_log2_q;
  logic [46:0] gold_log2_sum_q;
  logic [46:0] gate_log2_sum_q;
  logic [ 5:0] gold_log2_lead_q;
  logic [ 5:0] gate_log2_lead_q;
  logic         gold_log2_zero_q;
  logic         gate_log2_zero_q;
  logic [ 6:0] gold_log2_exp_base_q;
  logic [ 6:0] gate_log2_exp_base_q;
  logic [ 5:0] gold_log2_frac_idx_q;
  logic [ 5:0] gate_log2_frac_idx_q;
  logic [ 6:0] gold_log2_exp_q;
  logic [ 6:0] gate_log2_exp_q;
  logic         gold_log2_zero2_q;
  logic         gate_log2_zero2_q;
  logic [16:0] gold_log2_log_q;
  logic [16:0] gate_log2_log_q;
  logic         gold_log2_zero3_q;
  logic         gate_log2_zero3_q;
  logic [16:0] gold_log2_mul_a_q;
  logic [16:0] gate_log2_mul_a_q;
  logic [16:0] gold_log2_mul_b_q;
  logic [16:0] gate_log2_mul_b_q;
  logic [ 1:0] gold_log2_zero_pipe_q;
  logic [ 1:0] gate_log2_zero_pipe_q;
  logic [33:0] gold_log2_mul_p_o;
  logic [33:0] gate_log2_mul_p_o;
  logic [16:0] gold_err_q;
  logic [16:0] gate_err_q;
  logic [16:0] gold_err_mul_a_q;
  logic [16:0] gate_err_mul_a_q;
  logic [17:0] gold_err_mul_b_q;
  logic [17:0] gate_err_mul_b_q;
  logic [34:0] gold_err_mul_p_o;
  logic [34:0] gate_err_mul_p_o;
  logic [16:0] gold_quarter_q;
  logic [16:0] gate_quarter_q;
  logic [16:0] gold_gain_mul_a_q;
  logic [16:0] gate_gain_mul_a_q;
  logic [ 8:0] gold_gain_mul_b_q;
  logic [ 8:0] gate_gain_mul_b_q;
  logic [25:0] gold_gain_mul_p_o;
  logic [25:0] gate_gain_mul_p_o;
  logic [15:0] gold_step_raw_q;
  logic [15:0] gate_step_raw_q;
  logic [15:0] gold_step_q;
  logic [15:0] gate_step_q;

  // The compared registers are miter outputs made by expose, which keeps their
  // flattened names, so the ports are escaped identifiers.
  front_agc_miter u_miter (
      .in_clk_i   (clk_i),
      .in_rst_ni  (rst_ni),
      .in_sample_i(sample_i),
      .in_or_i    (or_i),
      .in_valid_i (valid_i),
      .in_cfg_i   (cfg_i),
      .\gold.square_valid_q    (gold_square_valid_q),
      .\gate.square_valid_q    (gate_square_valid_q),
      .\gold.square_or_q       (gold_square_or_q),
      .\gate.square_or_q       (gate_square_or_q),
      .\gold.count_q           (gold_count_q),
      .\gate.count_q           (gate_count_q),
      .\gold.block_log2_q      (gold_block_log2_q),
      .\gate.block_log2_q      (gate_block_log2_q),
      .\gold.acc_q             (gold_acc_q),
      .\gate.acc_q             (gate_acc_q),
      .\gold.or_count_q        (gold_or_count_q),
      .\gate.or_count_q        (gate_or_count_q),
      .\gold.block_valid_q     (gold_block_valid_q),
      .\gate.block_valid_q     (gate_block_valid_q),
      .\gold.block_over_q      (gold_block_over_q),
      .\gate.block_over_q      (gate_block_over_q),
      .\gold.u_log2.valid_q    (gold_log2_valid_q),
      .\gate.u_log2.valid_q    (gate_log2_valid_q),
      .\gold.power_valid       (gold_power_valid),
      .\gate.power_valid       (gate_power_valid),
      .\gold.power_db_o        (gold_power_db_o),
      .\gate.power_db_o        (gate_power_db_o),
      .\gold.step_valid_q      (gold_step_valid_q),
      .\gate.step_valid_q      (gate_step_valid_q),
      .\gold.word_q            (gold_word_q),
      .\gate.word_q            (gate_word_q),
      .\gold.u_square.a_q      (gold_square_a_q),
      .\gate.u_square.a_q      (gate_square_a_q),
      .\gold.u_square.b_q      (gold_square_b_q),
      .\gate.u_square.b_q      (gate_square_b_q),
      .\gold.u_square.p_o      (gold_square_p_o),
      .\gate.u_square.p_o      (gate_square_p_o),
      .\gold.block_sum_q       (gold_block_sum_q),
      .\gate.block_sum_q       (gate_block_sum_q),
      .\gold.block_sum_log2_q  (gold_block_sum_log2_q),
      .\gate.block_sum_log2_q  (gate_block_sum_log2_q),
      .\gold.u_log2.sum_q      (gold_log2_sum_q),
      .\gate.u_log2.sum_q      (gate_log2_sum_q),
      .\gold.u_log2.lead_q     (gold_log2_lead_q),
      .\gate.u_log2.lead_q     (gate_log2_lead_q),
      .\gold.u_log2.zero_q     (gold_log2_zero_q),
      .\gate.u_log2.zero_q     (gate_log2_zero_q),
      .\gold.u_log2.exp_base_q (gold_log2_exp_base_q),
      .\gate.u_log2.exp_base_q (gate_log2_exp_base_q),
      .\gold.u_log2.frac_idx_q (gold_log2_frac_idx_q),
      .\gate.u_log2.frac_idx_q (gate_log2_frac_idx_q),
      .\gold.u_log2.exp_q      (gold_log2_exp_q),
      .\gate.u_log2.exp_q      (gate_log2_exp_q),
      .\gold.u_log2.zero2_q    (gold_log2_zero2_q),
      .\gate.u_log2.zero2_q    (gate_log2_zero2_q),
      .\gold.u_log2.log_q      (gold_log2_log_q),
      .\gate.u_log2.log_q      (gate_log2_log_q),
      .\gold.u_log2.zero3_q    (gold_log2_zero3_q),
      .\gate.u_log2.zero3_q    (gate_log2_zero3_q),
      .\gold.u_log2.u_mul.a_q  (gold_log2_mul_a_q),
      .\gate.u_log2.u_mul.a_q  (gate_log2_mul_a_q),
      .\gold.u_log2.u_mul.b_q  (gold_log2_mul_b_q),
      .\gate.u_log2.u_mul.b_q  (gate_log2_mul_b_q),
      .\gold.u_log2.zero_pipe_q (gold_log2_zero_pipe_q),
      .\gate.u_log2.zero_pipe_q (gate_log2_zero_pipe_q),
      .\gold.u_log2.u_mul.p_o  (gold_log2_mul_p_o),
      .\gate.u_log2.u_mul.p_o  (gate_log2_mul_p_o),
      .\gold.err_q             (gold_err_q),
      .\gate.err_q             (gate_err_q),
      .\gold.u_err_mul.a_q     (gold_err_mul_a_q),
      .\gate.u_err_mul.a_q     (gate_err_mul_a_q),
      .\gold.u_err_mul.b_q     (gold_err_mul_b_q),
      .\gate.u_err_mul.b_q     (gate_err_mul_b_q),
      .\gold.u_err_mul.p_o     (gold_err_mul_p_o),
      .\gate.u_err_mul.p_o     (gate_err_mul_p_o),
      .\gold.quarter_q         (gold_quarter_q),
      .\gate.quarter_q         (gate_quarter_q),
      .\gold.u_gain_mul.a_q    (gold_gain_mul_a_q),
      .\gate.u_gain_mul.a_q    (gate_gain_mul_a_q),
      .\gold.u_gain_mul.b_q    (gold_gain_mul_b_q),
      .\gate.u_gain_mul.b_q    (gate_gain_mul_b_q),
      .\gold.u_gain_mul.p_o    (gold_gain_mul_p_o),
      .\gate.u_gain_mul.p_o    (gate_gain_mul_p_o),
      .\gold.step_raw_q        (gold_step_raw_q),
      .\gate.step_raw_q        (gate_step_raw_q),
      .\gold.step_q            (gold_step_q),
      .\gate.step_q            (gate_step_q)
  );

  // ===========================================================================
  // Multipliers
  // ===========================================================================

  // The products are cut points. A product of equal operands is made equal in
  // both copies, which every multiplier satisfies.
  logic square_same_q = 1'b0;
  logic log2_same_q = 1'b0;
  logic err_same_q = 1'b0;
  logic gain_same_q = 1'b0;

  always_ff @(posedge clk_i) begin
    square_same_q <= gold_square_a_q == gate_square_a_q && gold_square_b_q == gate_square_b_q;
    log2_same_q   <= gold_log2_mul_a_q == gate_log2_mul_a_q
                     && gold_log2_mul_b_q == gate_log2_mul_b_q;
    err_same_q    <= gold_err_mul_a_q == gate_err_mul_a_q && gold_err_mul_b_q == gate_err_mul_b_q;
    gain_same_q   <= gold_gain_mul_a_q == gate_gain_mul_a_q
                     && gold_gain_mul_b_q == gate_gain_mul_b_q;
  end

  always_comb begin
    if (square_same_q) begin
      assume (gold_square_p_o == gate_square_p_o);
    end
    if (log2_same_q) begin
      assume (gold_log2_mul_p_o == gate_log2_mul_p_o);
    end
    if (err_same_q) begin
      assume (gold_err_mul_p_o == gate_err_mul_p_o);
    end
    if (gain_same_q) begin
      assume (gold_gain_mul_p_o == gate_gain_mul_p_o);
    end
  end

  // ===========================================================================
  // Registers with reset
  // ===========================================================================

  always_comb begin
    assert (gold_square_valid_q == gate_square_valid_q);
    assert (gold_square_or_q == gate_square_or_q);
    assert (gold_count_q == gate_count_q);
    assert (gold_block_log2_q == gate_block_log2_q);
    assert (gold_acc_q == gate_acc_q);
    assert (gold_or_count_q == gate_or_count_q);
    assert (gold_block_valid_q == gate_block_valid_q);
    assert (gold_block_over_q == gate_block_over_q);
    assert (gold_log2_valid_q == gate_log2_valid_q);
    assert (gold_power_valid == gate_power_valid);
    assert (gold_power_db_o == gate_power_db_o);
    assert (gold_step_valid_q == gate_step_valid_q);
    assert (gold_word_q == gate_word_q);
  end

  // ===========================================================================
  // Registers without reset
  // ===========================================================================

  // Each is equal while the valid bit of its stage is set. The block sum is
  // loaded by the fault outside a block end, so it is compared only while the
  // block valid bit is set.
  always_comb begin
    if (gold_square_valid_q[0]) begin
      assert (gold_square_a_q == gate_square_a_q);
      assert (gold_square_b_q == gate_square_b_q);
    end
    if (gold_square_valid_q[1]) begin
      assert (gold_square_p_o == gate_square_p_o);
    end

    if (gold_block_valid_q) begin
      assert (gold_block_sum_q == gate_block_sum_q);
      assert (gold_block_sum_log2_q == gate_block_sum_log2_q);
    end
    if (gold_log2_valid_q[0]) begin
      assert (gold_log2_sum_q == gate_log2_sum_q);
      assert (gold_log2_lead_q == gate_log2_lead_q);
      assert (gold_log2_zero_q == gate_log2_zero_q);
      assert (gold_log2_exp_base_q == gate_log2_exp_base_q);
    end
    if (gold_log2_valid_q[1]) begin
      assert (gold_log2_frac_idx_q == gate_log2_frac_idx_q);
      assert (gold_log2_exp_q == gate_log2_exp_q);
      assert (gold_log2_zero2_q == gate_log2_zero2_q);
    end
    if (gold_log2_valid_q[2]) begin
      assert (gold_log2_log_q == gate_log2_log_q);
      assert (gold_log2_zero3_q == gate_log2_zero3_q);
    end
    if (gold_log2_valid_q[3]) begin
      assert (gold_log2_mul_a_q == gate_log2_mul_a_q);
      assert (gold_log2_mul_b_q == gate_log2_mul_b_q);
      assert (gold_log2_zero_pipe_q[0] == gate_log2_zero_pipe_q[0]);
    end
    if (gold_log2_valid_q[4]) begin
      assert (gold_log2_mul_p_o == gate_log2_mul_p_o);
      assert (gold_log2_zero_pipe_q[1] == gate_log2_zero_pipe_q[1]);
    end

    if (gold_step_valid_q[0]) begin
      assert (gold_err_q == gate_err_q);
    end
    if (gold_step_valid_q[1]) begin
      assert (gold_err_mul_a_q == gate_err_mul_a_q);
      assert (gold_err_mul_b_q == gate_err_mul_b_q);
    end
    if (gold_step_valid_q[2]) begin
      assert (gold_err_mul_p_o == gate_err_mul_p_o);
    end
    if (gold_step_valid_q[3]) begin
      assert (gold_quarter_q == gate_quarter_q);
    end
    if (gold_step_valid_q[4]) begin
      assert (gold_gain_mul_a_q == gate_gain_mul_a_q);
      assert (gold_gain_mul_b_q == gate_gain_mul_b_q);
    end
    if (gold_step_valid_q[5]) begin
      assert (gold_gain_mul_p_o == gate_gain_mul_p_o);
    end
    if (gold_step_valid_q[6]) begin
      assert (gold_step_raw_q == gate_step_raw_q);
    end
    if (gold_step_valid_q[7]) begin
      assert (gold_step_q == gate_step_q);
    end
  end

endmodule
