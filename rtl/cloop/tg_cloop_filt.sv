// -----------------------------------------------------------------------------
// tg_cloop_filt.sv : loop filter, integrators, smoother and phase deviation
// -----------------------------------------------------------------------------

module tg_cloop_filt
  import tg_pkg::*;
  import tg_cloop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                   step_i,
    input logic        [     5:0] cyc_i,
    input loop_cmd_t              cmd_i,
    input logic                   strobe_i,
    input logic                   reseed_i,
    input logic                   sc_i,
    input gain_t                  gain_i,
    input logic        [     4:0] smooth_i,
    input logic        [     4:0] leak_i,
    input logic signed [ErrW-1:0] err_pll_i,
    input logic signed [ErrW-1:0] err_sym_i,
    input logic signed [ErrW-1:0] err_wide_i,
    input logic signed [ErrW-1:0] err_narrow_i,
    input logic                   end8_i,
    input logic                   end32_i,
    input logic signed [IntW-1:0] freq_w_i,
    input logic signed [IntW-1:0] rate_w_i,
    input logic signed [IntW-1:0] fs_w_i,
    input logic signed [IntW-1:0] rs_w_i,
    input logic signed [PsiW-1:0] psi_w_i,
    input logic signed [IntW-1:0] restore_freq_i,
    input logic signed [IntW-1:0] restore_rate_i,

    output logic signed [          IntW-1:0] freq_new_o,
    output logic signed [          IntW-1:0] rate_new_o,
    output logic        [IntW-FreqFracW-1:0] word_o,
    output logic signed [          IntW-1:0] fs_new_o,
    output logic signed [          IntW-1:0] rs_new_o,
    output logic signed [          PsiW-1:0] psi_add_o,
    output logic signed [          PsiW-1:0] psi_leak_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned GprodW = ErrW + MantW + 1;

  // schedule, cycles after the sample register
  localparam logic [5:0] CycPredict = 6'd4;
  localparam logic [5:0] CycGain = 6'd13;
  localparam logic [5:0] CycTerm = 6'd16;
  localparam logic [5:0] CycShift = 6'd17;
  localparam logic [5:0] CycRate = 6'd18;
  localparam logic [5:0] CycFreq = 6'd19;
  localparam logic [5:0] CycWord = 6'd20;
  localparam logic [5:0] CycResid = 6'd20;
  localparam logic [5:0] CycSmoothShift = 6'd21;
  localparam logic [5:0] CycSmooth = 6'd22;
  localparam logic [5:0] CycPsiStep = 6'd23;
  localparam logic [5:0] CycPsiAdd = 6'd24;
  localparam logic [5:0] CycPsiShift = 6'd25;

  // ===========================================================================
  // Loop filter
  // ===========================================================================

  logic                               pll_q;
  logic                               update_q;
  logic                               quarter_q;
  logic signed [ErrW-1:0]             ga_q;
  logic signed [     2:0][   MantW:0] gb_q;
  logic signed [     2:0][GprodW-1:0] gp;
  logic signed [     2:0][  IntW-1:0] term_q;

  always_ff @(posedge clk_i) begin
    if (step_i && cyc_i == CycGain) begin
      pll_q     <= is_pll(cmd_i.mode);
      update_q  <= 1'b0;
      quarter_q <= cmd_i.mode == LoopFllNarrow && sc_i;
      ga_q      <= '0;
      unique case (cmd_i.mode)
        LoopPll: begin
          update_q <= 1'b1;
          ga_q     <= err_pll_i;
        end
        LoopCostas: begin
          update_q <= 1'b1;
          ga_q     <= err_sym_i;
        end
        LoopFllWide: begin
          update_q <= end8_i;
          ga_q     <= sc_i ? err_sym_i : err_wide_i;
        end
        LoopFllNarrow: begin
          update_q <= end32_i;
          ga_q     <= sc_i ? err_sym_i : err_narrow_i;
        end
        default: begin
        end
      endcase
      gb_q <= {{1'b0, gain_i.k3.mant}, {1'b0, gain_i.k2.mant}, {1'b0, gain_i.k1.mant}};
    end
  end

  for (genvar k = 0; k < 3; k++) begin : g_gain_mul
    tg_mul #(
        .AW    (ErrW),
        .BW    (MantW + 1),
        .Stages(2)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  (ga_q),
        .b_i  (gb_q[k]),
        .p_o  (gp[k])
    );
  end

  logic signed [2:0][GprodW-1:0] gp_q;
  logic        [2:0][ShiftW-1:0] gshift;
  logic        [4:0]             lift;

  assign gshift = {gain_i.k3.shift, gain_i.k2.shift, gain_i.k1.shift};

  // The symbol error of the narrow FLL arrives at a quarter, so its products
  // are lifted by two more bits.
  assign lift   = quarter_q ? 5'd18 : 5'd16;

  always_ff @(posedge clk_i) begin
    if (step_i && cyc_i == CycTerm) begin
      gp_q <= gp;
    end
    if (step_i && cyc_i == CycShift) begin
      for (int k = 0; k < 3; k++) begin
        term_q[k] <= update_q ? sat_int(((WideW + 16)'($signed(gp_q[k])) <<< lift) >>> gshift[k]) :
            '0;
      end
    end
  end

  // integrators, frequency from the old rate as in the gain design
  logic signed [IntW-1:0] rate_new_q;
  logic signed [IntW-1:0] freq_mid_q;
  logic signed [IntW-1:0] freq_new_q;
  logic signed [IntW-1:0] word_q;
  logic signed [IntW-1:0] rate_base_q;
  logic signed [IntW-1:0] freq_inc_q;

  always_ff @(posedge clk_i) begin
    if (step_i && cyc_i == CycPredict) begin
      rate_base_q <= reseed_i ? rs_w_i : rate_w_i;
      freq_inc_q  <= cmd_i.step ? cmd_i.step_freq : rate_w_i >>> RateFracW;
    end
    if (step_i && cyc_i == CycRate) begin
      if (cmd_i.load) begin
        rate_new_q <= IntW'(cmd_i.rate) <<< RateFracW;
        freq_mid_q <= cmd_i.freq;
      end else if (cmd_i.restore) begin
        rate_new_q <= restore_rate_i;
        freq_mid_q <= restore_freq_i;
      end else if (cmd_i.step) begin
        rate_new_q <= rate_w_i;
        freq_mid_q <= add_sat(freq_w_i, freq_inc_q);
      end else begin
        rate_new_q <= add_sat(rate_base_q, term_q[2]);
        freq_mid_q <= add_sat(freq_w_i, freq_inc_q);
      end
    end
    if (step_i && cyc_i == CycFreq) begin
      freq_new_q <= strobe_i ? freq_mid_q : add_sat(freq_mid_q, term_q[1]);
    end
    if (step_i && cyc_i == CycWord) begin
      word_q <= (strobe_i || !pll_q) ? freq_new_q : add_sat(freq_new_q, term_q[0]);
    end
  end

  // ===========================================================================
  // Smoother and phase deviation
  // ===========================================================================

  logic signed [IntW-1:0] predict_q;
  logic signed [IntW-1:0] fs_new_q;
  logic signed [IntW-1:0] rs_new_q;
  logic signed [IntW-1:0] fs_step_q;
  logic signed [IntW-1:0] resid_q;
  logic signed [IntW-1:0] alpha_term_q;
  logic signed [IntW-1:0] beta_term_q;
  logic signed [IntW-1:0] psi_step_q;
  logic signed [PsiW-1:0] psi_add_q;
  logic signed [PsiW-1:0] psi_leak_q;
  logic        [     5:0] beta_shift;

  assign beta_shift = 6'({smooth_i, 1'b0}) + 6'd2 - 6'(RateFracW);

  // A step_i moves the smoothed frequency with the integrator and keeps the
  // smoothed rate, so a step_i of zero only clears the coast memory.
  logic signed [IntW-1:0] fs_next;
  logic signed [IntW-1:0] rs_next;

  always_comb begin
    if (cmd_i.step) begin
      fs_next = fs_step_q;
      rs_next = rs_w_i;
    end else if (strobe_i) begin
      fs_next = freq_new_q;
      rs_next = rate_new_q;
    end else begin
      fs_next = add_sat(predict_q, alpha_term_q);
      rs_next = add_sat(rs_w_i, beta_term_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i && cyc_i == CycPredict) begin
      predict_q <= add_sat(fs_w_i, rs_w_i >>> RateFracW);
      fs_step_q <= add_sat(fs_w_i, cmd_i.step_freq);
    end
    if (step_i && cyc_i == CycResid) begin
      resid_q <= sub_sat(freq_new_q, predict_q);
    end
    if (step_i && cyc_i == CycSmoothShift) begin
      alpha_term_q <= resid_q >>> smooth_i;
      beta_term_q  <= resid_q >>> beta_shift;
    end
    if (step_i && cyc_i == CycSmooth) begin
      fs_new_q <= fs_next;
      rs_new_q <= rs_next;
    end
    if (step_i && cyc_i == CycPsiStep) begin
      psi_step_q <= sub_sat(word_q, fs_new_q) >>> 11;
    end
    if (step_i && cyc_i == CycPsiAdd) begin
      psi_add_q <= sat_psi(add_sat(IntW'(psi_w_i), psi_step_q));
    end
    if (step_i && cyc_i == CycPsiShift) begin
      psi_leak_q <= psi_add_q >>> leak_i;
    end
  end


  assign freq_new_o = freq_new_q;
  assign rate_new_o = rate_new_q;
  assign word_o     = word_q[IntW-1:FreqFracW];
  assign fs_new_o   = fs_new_q;
  assign rs_new_o   = rs_new_q;
  assign psi_add_o  = psi_add_q;
  assign psi_leak_o = psi_leak_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Integrator checks. Each reference is the sum of the same operands two
  // bits wider, clamped at the stated limit, so a wrap or a wrong clamp in
  // the saturating adders shows as a mismatch. An element of a signed packed
  // array is unsigned, so the terms are cast back to signed.
  localparam int unsigned RefW = IntW + 2;

  function automatic logic signed [IntW-1:0] clamp_int(input logic signed [RefW-1:0] sum);
    if (sum > RefW'(IntMax)) begin
      return IntMax;
    end else if (sum < RefW'(IntMin)) begin
      return IntMin;
    end
    return IntW'(sum);
  endfunction

  function automatic logic signed [PsiW-1:0] clamp_psi(input logic signed [RefW-1:0] sum);
    if (sum > RefW'((64'sd1 <<< (PsiW - 1)) - 1)) begin
      return PsiW'((64'sd1 <<< (PsiW - 1)) - 1);
    end else if (sum < -RefW'(64'sd1 <<< (PsiW - 1))) begin
      return PsiW'(-(64'sd1 <<< (PsiW - 1)));
    end
    return PsiW'(sum);
  endfunction

  logic signed [RefW-1:0] rate_ref_q;
  logic signed [RefW-1:0] freq_mid_ref_q;
  logic signed [RefW-1:0] freq_new_ref_q;
  logic signed [RefW-1:0] word_ref_q;
  logic signed [RefW-1:0] fs_ref_q;
  logic signed [RefW-1:0] rs_ref_q;
  logic signed [RefW-1:0] psi_ref_q;
  logic                   plain_q;

  always_ff @(posedge clk_i) begin
    if (step_i && cyc_i == CycRate) begin
      rate_ref_q     <= RefW'(rate_base_q) + RefW'($signed(term_q[2]));
      freq_mid_ref_q <= RefW'(freq_w_i) + RefW'(rate_w_i >>> RateFracW);
    end
    if (step_i && cyc_i == CycFreq) begin
      freq_new_ref_q <= RefW'(freq_mid_q) + RefW'($signed(term_q[1]));
    end
    if (step_i && cyc_i == CycWord) begin
      word_ref_q <= RefW'(freq_new_q) + RefW'($signed(term_q[0]));
    end
    if (step_i && cyc_i == CycSmooth) begin
      fs_ref_q <= RefW'(predict_q) + RefW'(resid_q >>> smooth_i);
      rs_ref_q <= RefW'(rs_w_i) + RefW'(resid_q >>> beta_shift);
    end
    if (step_i && cyc_i == CycPsiAdd) begin
      psi_ref_q <= RefW'(psi_w_i) + RefW'(psi_step_q);
    end
    plain_q <= !strobe_i;
  end

  `TG_ASSERT_IMPL(a_rate_sat, step_i && cyc_i == CycRate + 1 && plain_q, rate_new_q == clamp_int(
                  rate_ref_q))
  `TG_ASSERT_IMPL(a_freq_rate_sat, step_i && cyc_i == CycRate + 1 && plain_q,
                  freq_mid_q == clamp_int(freq_mid_ref_q))
  `TG_ASSERT_IMPL(a_freq_sat, step_i && cyc_i == CycFreq + 1 && plain_q, freq_new_q == clamp_int(
                  freq_new_ref_q))
  `TG_ASSERT_IMPL(a_word_sat, step_i && cyc_i == CycWord + 1 && plain_q && pll_q,
                  word_q == clamp_int(word_ref_q))
  `TG_ASSERT_IMPL(a_smooth_freq_sat, step_i && cyc_i == CycSmooth + 1 && plain_q,
                  fs_new_q == clamp_int(fs_ref_q))
  `TG_ASSERT_IMPL(a_smooth_rate_sat, step_i && cyc_i == CycSmooth + 1 && plain_q,
                  rs_new_q == clamp_int(rs_ref_q))
  `TG_ASSERT_IMPL(a_psi_sat, step_i && cyc_i == CycPsiAdd + 1, psi_add_q == clamp_psi(psi_ref_q))
`endif

endmodule
