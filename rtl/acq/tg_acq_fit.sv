// -----------------------------------------------------------------------------
// tg_acq_fit.sv : M-window, trend fit and variance test
// -----------------------------------------------------------------------------

module tg_acq_fit
  import tg_pkg::*;
  import tg_acq_pkg::*;
#(
    parameter int unsigned TimeLowW = 49
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumChan-1:0] clear_i,

    input logic                       push_i,
    input logic        [   ChanW-1:0] chan_i,
    input logic signed [NcoFreqW-1:0] freq_i,
    input logic        [TimeLowW-1:0] start_time_i,
    input logic        [TimeLowW-1:0] end_time_i,
    input logic                       flag_i,
    input logic                       m8_i,
    input logic        [        15:0] var_thr_i,
    input claim_t      [ NumChan-1:0] claim_i,

    output logic                    done_o,
    output logic                    detect_o,
    output logic signed [FreqW-1:0] freq_o,
    output logic signed [RateW-1:0] rate_o
);

  `include "tg_assert.svh"

  localparam int unsigned Depth = 8;
  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned StampW = AcqStampW;
  localparam int unsigned StampLsb = 14;
  localparam int unsigned PosLsb = 18;
  localparam int unsigned SampW = 16;
  localparam int unsigned SumW = 18;
  localparam int unsigned SqSumW = 36;
  localparam int unsigned CenW = 39;
  localparam int unsigned ProdW = 2 * CenW - 1;
  localparam int unsigned DivNW = 60;
  localparam int unsigned RateShift = 22;
  localparam int unsigned MeanShift = 26;
  localparam int unsigned HalfShift = 11;
  localparam int unsigned DtW = CenW - 1;
  localparam int unsigned DriftW = 48;
  localparam int unsigned OffsetW = DriftW + 1;
  localparam int unsigned MeanLsb = MeanShift - 3;
  localparam int unsigned MeanW = OffsetW - MeanLsb;
  localparam int unsigned EstW = FreqW + 2;
  localparam int unsigned ClaimBins = 4;
  localparam logic signed [NcoFreqW:0] ClaimSpan = (NcoFreqW + 1)'(ClaimBins << 22);

  localparam logic [2:0] RefLast = 3'd1;
  localparam logic [2:0] CentreLast = 3'd3;
  localparam logic [2:0] CompareLast = 3'd3;
  localparam logic [2:0] EstimateLast = 3'd5;
  localparam logic [2:0] ClaimsLast = 3'd3;

  typedef enum logic [3:0] {
    FitIdle,
    FitCheck,
    FitRef,
    FitSums,
    FitCentre,
    FitMulX,
    FitMulY,
    FitMulZ,
    FitCompare,
    FitDivide,
    FitMulRate,
    FitEstimate,
    FitClaims,
    FitDone
  } fit_state_e;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  fit_state_e             state_q;
  logic       [ChanW-1:0] chan_q;
  logic                   m8_q;
  logic       [   IdxW:0] index_q;
  logic       [      2:0] step_q;
  logic       [      2:0] last_step;
  logic       [   IdxW:0] window;
  logic                   full;
  logic                   issue;
  logic                   draining;
  logic       [   IdxW:0] run;

  assign window = m8_q ? (IdxW + 1)'(8) : (IdxW + 1)'(4);
  assign full   = run >= window;
  assign issue  = (state_q == FitSums) && (index_q < window);

  always_comb begin
    unique case (state_q)
      FitRef:      last_step = RefLast;
      FitCompare:  last_step = CompareLast;
      FitEstimate: last_step = EstimateLast;
      FitClaims:   last_step = ClaimsLast;
      default:     last_step = CentreLast;
    endcase
  end

  // ===========================================================================
  // Windows
  // ===========================================================================

  acq_entry_t read_q;

  tg_acq_window #(
      .Depth(Depth)
  ) u_window (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .push_i  (push_i),
      .chan_i  (chan_i),
      .freq_i  (freq_i),
      .stamp_i (start_time_i[StampLsb+:StampW]),
      .flag_i  (flag_i),
      .read_chan_i (chan_q),
      .read_index_i(index_q[IdxW-1:0]),
      .run_o   (run),
      .entry_o (read_q)
  );

  // ===========================================================================
  // Samples and sums
  // ===========================================================================

  function automatic logic signed [SampW-1:0] sat15(logic signed [NcoFreqW-1:0] value);
    if (value > NcoFreqW'(16383)) begin
      return SampW'(16383);
    end else if (value < -NcoFreqW'(16384)) begin
      return -SampW'(16384);
    end
    return SampW'(value);
  endfunction

  logic                       select_valid_q;
  logic                       read_valid_q;
  logic                       diff_valid_q;
  logic                       sample_valid_q;
  logic                       operand_valid_q;
  logic                       product_valid_q;

  logic signed [NcoFreqW-1:0] ref_freq_q;
  logic        [  StampW-1:0] ref_stamp_q;
  logic signed [NcoFreqW-1:0] freq_diff_q;
  logic        [  StampW-1:0] stamp_diff_q;
  logic signed [   SampW-1:0] d_q;
  logic signed [   SampW-1:0] t_q;
  logic signed [    SumW-1:0] st_q;
  logic signed [    SumW-1:0] sd_q;
  logic signed [  SqSumW-1:0] stt_q;
  logic signed [  SqSumW-1:0] sdd_q;
  logic signed [  SqSumW-1:0] std_q;

  assign draining = select_valid_q || read_valid_q || diff_valid_q || sample_valid_q
                 || operand_valid_q || product_valid_q;

  // products, shared by the window and the centring
  logic signed [  SumW-1:0] op_t;
  logic signed [  SumW-1:0] op_d;
  logic signed [2*SumW-1:0] tt_product;
  logic signed [2*SumW-1:0] dd_product;
  logic signed [2*SumW-1:0] td_product;

  assign op_t = (state_q == FitCentre) ? st_q : SumW'(t_q);
  assign op_d = (state_q == FitCentre) ? sd_q : SumW'(d_q);

  tg_mul #(
      .AW    (SumW),
      .BW    (SumW),
      .Stages(2)
  ) u_mul_tt (
      .clk_i(clk_i),
      .a_i  (op_t),
      .b_i  (op_t),
      .p_o  (tt_product)
  );

  tg_mul #(
      .AW    (SumW),
      .BW    (SumW),
      .Stages(2)
  ) u_mul_dd (
      .clk_i(clk_i),
      .a_i  (op_d),
      .b_i  (op_d),
      .p_o  (dd_product)
  );

  tg_mul #(
      .AW    (SumW),
      .BW    (SumW),
      .Stages(2)
  ) u_mul_td (
      .clk_i(clk_i),
      .a_i  (op_t),
      .b_i  (op_d),
      .p_o  (td_product)
  );

  always_ff @(posedge clk_i) begin
    // reference entry
    if ((state_q == FitRef) && (step_q == RefLast)) begin
      ref_freq_q  <= read_q.freq;
      ref_stamp_q <= read_q.stamp;
    end

    // differences and limits
    freq_diff_q  <= read_q.freq - ref_freq_q;
    stamp_diff_q <= read_q.stamp - ref_stamp_q;
    d_q          <= sat15(freq_diff_q >>> PosLsb);
    t_q          <= sat15(NcoFreqW'(signed'(stamp_diff_q)));

    // sums over the window
    if (state_q == FitCheck) begin
      st_q  <= '0;
      sd_q  <= '0;
      stt_q <= '0;
      sdd_q <= '0;
      std_q <= '0;
    end else begin
      if (sample_valid_q) begin
        st_q <= st_q + SumW'(t_q);
        sd_q <= sd_q + SumW'(d_q);
      end
      if (product_valid_q) begin
        stt_q <= stt_q + SqSumW'(tt_product);
        sdd_q <= sdd_q + SqSumW'(dd_product);
        std_q <= std_q + SqSumW'(td_product);
      end
    end
  end

  // ===========================================================================
  // Trend and variance test
  // ===========================================================================

  logic        [        DtW-1:0] end_high_q;
  logic        [        DtW-1:0] start_high_q;
  logic                          borrow_q;
  logic        [        DtW-1:0] half_look_q;
  // the low bit only carries the borrow in
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [          DtW:0] half_diff;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [           15:0] var_thr_q;
  logic signed [       CenW-1:0] ctt_q;
  logic signed [       CenW-1:0] cdd_q;
  logic signed [       CenW-1:0] ctd_q;
  logic        [       CenW-1:0] ctd_abs_q;
  logic        [        DtW-1:0] dt_q;
  logic signed [       SumW+4:0] tbar;
  logic        [      ProdW-1:0] x_q;
  logic        [      ProdW-1:0] y_q;
  logic        [      ProdW-1:0] z_q;
  logic        [      ProdW/2:0] sum_low_q;
  logic        [ProdW-ProdW/2:0] sum_high_q;
  logic                          var_ok_q;

  // The look length is split at the shift, so the subtraction is done on the
  // kept bits with the borrow of the dropped ones.
  assign half_diff = {end_high_q, 1'b0} - {start_high_q, borrow_q};
  assign tbar      = ((SumW + 5)'(st_q) <<< 4) >>> (m8_q ? 3 : 2);

  // shared sequential units
  logic                       mul_start;
  logic signed [    CenW-1:0] mul_a;
  logic        [     DtW-1:0] mul_b;
  logic                       mul_done;
  logic signed [CenW+DtW-1:0] mul_product;
  logic                       div_start;
  logic        [   DivNW-1:0] div_dividend;
  logic                       div_done;
  logic        [   DivNW-1:0] div_quotient;
  logic signed [   RateW-1:0] rate_q;

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    unique case (state_q)
      FitMulX: begin
        mul_a = cdd_q;
        mul_b = DtW'(ctt_q);
      end
      FitMulY: begin
        mul_a = CenW'(ctd_abs_q);
        mul_b = DtW'(ctd_abs_q);
      end
      FitMulZ: begin
        mul_a = CenW'({var_thr_q, 6'd0}) >> (m8_q ? 0 : 2);
        mul_b = DtW'(ctt_q);
      end
      FitMulRate: begin
        mul_a = CenW'(rate_q);
        mul_b = dt_q;
      end
      default: begin
      end
    endcase
  end

  assign mul_start = (step_q == 3'd0) && ((state_q == FitMulX) || (state_q == FitMulY)
                                       || (state_q == FitMulZ) || (state_q == FitMulRate));
  assign div_start = (state_q == FitDivide) && (step_q == 3'd0);
  assign div_dividend = DivNW'(ctd_abs_q) << RateShift;

  tg_acq_seqmul #(
      .AW(CenW),
      .BW(DtW)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (mul_start),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .done_o   (mul_done),
      .product_o(mul_product)
  );

  tg_acq_seqdiv #(
      .NW(DivNW),
      .DW(CenW - 1)
  ) u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .dividend_i(div_dividend),
      .divisor_i ((CenW - 1)'(ctt_q)),
      .done_o    (div_done),
      .quotient_o(div_quotient)
  );

  always_ff @(posedge clk_i) begin
    // look length at the push, halved
    if (push_i && (state_q == FitIdle)) begin
      end_high_q   <= end_time_i[HalfShift+:DtW];
      start_high_q <= start_time_i[HalfShift+:DtW];
      borrow_q     <= end_time_i[HalfShift-1:0] < start_time_i[HalfShift-1:0];
      var_thr_q    <= var_thr_i;
    end
    if (state_q == FitCheck) begin
      half_look_q <= half_diff[DtW:1];
    end

    // centred sums
    if ((state_q == FitCentre) && (step_q == 3'd2)) begin
      ctt_q <= (CenW'(stt_q) <<< (m8_q ? 3 : 2)) - CenW'(tt_product);
      cdd_q <= (CenW'(sdd_q) <<< (m8_q ? 3 : 2)) - CenW'(dd_product);
      ctd_q <= (CenW'(std_q) <<< (m8_q ? 3 : 2)) - CenW'(td_product);
    end
    if ((state_q == FitCentre) && (step_q == CentreLast)) begin
      ctd_abs_q <= ctd_q[CenW-1] ? CenW'(-ctd_q) : CenW'(ctd_q);
      dt_q      <= half_look_q - DtW'(tbar);
    end

    // products for the variance test
    if (mul_done && (state_q == FitMulX)) begin
      x_q <= ProdW'(mul_product);
    end
    if (mul_done && (state_q == FitMulY)) begin
      y_q <= ProdW'(mul_product);
    end
    if (mul_done && (state_q == FitMulZ)) begin
      z_q <= ProdW'(mul_product);
    end
    if ((state_q == FitCompare) && (step_q == 3'd0)) begin
      sum_low_q <= (ProdW / 2 + 1)'(y_q[ProdW/2-1:0]) + (ProdW / 2 + 1)'(z_q[ProdW/2-1:0]);
      sum_high_q <= (ProdW - ProdW / 2 + 1)'(y_q[ProdW-1:ProdW/2])
                  + (ProdW - ProdW / 2 + 1)'(z_q[ProdW-1:ProdW/2]);
    end
    if ((state_q == FitCompare) && (step_q == 3'd1)) begin
      sum_high_q <= sum_high_q + (ProdW - ProdW / 2 + 1)'(sum_low_q[ProdW/2]);
    end
  end

  // ===========================================================================
  // Rate and estimate
  // ===========================================================================

  logic                      rate_over_q;
  logic                      drift_high_q;
  logic                      drift_low_q;
  logic signed [ DriftW-1:0] drift_q;
  logic signed [  MeanW-1:0] offset_high;
  logic signed [OffsetW-1:0] offset_q;
  logic signed [   EstW-1:0] estimate_q;
  logic signed [  FreqW-1:0] freq_q;

  // The mean term has no bits below MeanLsb, so only the upper part of the
  // offset takes an adder.
  assign offset_high = MeanW'(signed'(drift_q[DriftW-1:MeanLsb]))
                     + (MeanW'(sd_q) <<< (m8_q ? 0 : 1));

  always_ff @(posedge clk_i) begin
    // rate
    if ((state_q == FitDivide) && div_done) begin
      rate_over_q <= div_quotient > DivNW'({1'b0, {(RateW - 1) {1'b1}}});
    end
    if ((state_q == FitDivide) && (step_q == 3'd2)) begin
      if (rate_over_q) begin
        rate_q <= ctd_q[CenW-1] ? {1'b1, {(RateW - 1) {1'b0}}} : {1'b0, {(RateW - 1) {1'b1}}};
      end else begin
        rate_q <= ctd_q[CenW-1] ? -RateW'(div_quotient) : RateW'(div_quotient);
      end
    end

    // drift, offset and estimate at the end of the look
    if ((state_q == FitEstimate) && (step_q == 3'd0)) begin
      drift_high_q <= mul_product > (CenW + DtW)'(48'sh7fff_ffff_ffff);
      drift_low_q  <= mul_product < -(CenW + DtW)'(48'sh7fff_ffff_ffff);
    end
    if ((state_q == FitEstimate) && (step_q == 3'd1)) begin
      if (drift_high_q) begin
        drift_q <= 48'sh7fff_ffff_ffff;
      end else if (drift_low_q) begin
        drift_q <= -48'sh7fff_ffff_ffff;
      end else begin
        drift_q <= DriftW'(mul_product);
      end
    end
    if ((state_q == FitEstimate) && (step_q == 3'd2)) begin
      offset_q <= {offset_high, drift_q[MeanLsb-1:0]};
    end
    if ((state_q == FitEstimate) && (step_q == 3'd3)) begin
      estimate_q <= {
        (EstW - FreqFracW)'(ref_freq_q) + (EstW - FreqFracW)'(offset_q >>> FreqFracW),
        offset_q[FreqFracW-1:0]
      };
    end
    if ((state_q == FitEstimate) && (step_q == 3'd4)) begin
      if (estimate_q[FreqW+1:FreqW-1] == '0 || estimate_q[FreqW+1:FreqW-1] == '1) begin
        freq_q <= FreqW'(estimate_q);
      end else begin
        freq_q <= estimate_q[FreqW+1] ? {1'b1, {(FreqW - 1) {1'b0}}} : {1'b0, {(FreqW - 1) {1'b1}}};
      end
    end
  end

  // ===========================================================================
  // Claim check
  // ===========================================================================

  logic signed [NcoFreqW-1:0] claim_freq_q  [NumChan];
  logic signed [  NcoFreqW:0] claim_diff_q  [NumChan];
  logic        [ NumChan-1:0] claim_valid_q;
  logic        [ NumChan-1:0] claim_hit_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumChan; c++) begin
      if ((state_q == FitClaims) && (step_q == 3'd0)) begin
        claim_freq_q[c]  <= claim_i[c].freq;
        claim_valid_q[c] <= claim_i[c].valid && (ChanW'(c) != chan_q);
      end
      if ((state_q == FitClaims) && (step_q == 3'd1)) begin
        claim_diff_q[c] <= (NcoFreqW + 1)'(freq_q >>> FreqFracW) - (NcoFreqW + 1)'(claim_freq_q[c]);
      end
      if ((state_q == FitClaims) && (step_q == 3'd2)) begin
        claim_hit_q[c] <= claim_valid_q[c] && (claim_diff_q[c] <= ClaimSpan)
                       && (claim_diff_q[c] >= -ClaimSpan);
      end
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  logic detect_q;
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= FitIdle;
      chan_q          <= '0;
      m8_q            <= 1'b0;
      index_q         <= '0;
      step_q          <= '0;
      select_valid_q  <= 1'b0;
      read_valid_q    <= 1'b0;
      diff_valid_q    <= 1'b0;
      sample_valid_q  <= 1'b0;
      operand_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      detect_q        <= 1'b0;
      done_q          <= 1'b0;
      var_ok_q        <= 1'b0;
    end else begin
      done_q          <= 1'b0;
      select_valid_q  <= issue;
      read_valid_q    <= select_valid_q;
      diff_valid_q    <= read_valid_q;
      sample_valid_q  <= diff_valid_q;
      operand_valid_q <= sample_valid_q;
      product_valid_q <= operand_valid_q;
      unique case (state_q)
        FitIdle: begin
          if (push_i) begin
            state_q  <= FitCheck;
            chan_q   <= chan_i;
            m8_q     <= m8_i;
            index_q  <= '0;
            step_q   <= '0;
            detect_q <= 1'b0;
          end
        end
        FitCheck: begin
          state_q <= full ? FitRef : FitDone;
        end
        FitSums: begin
          if (issue) begin
            index_q <= index_q + 1'b1;
          end else if (!draining) begin
            state_q <= FitCentre;
          end
        end
        FitRef, FitCentre, FitCompare, FitEstimate, FitClaims: begin
          step_q <= step_q + 1'b1;
          if (step_q == last_step) begin
            step_q <= '0;
            unique case (state_q)
              FitRef:      state_q <= FitSums;
              FitCentre:   state_q <= (ctt_q > '0) ? FitMulX : FitDone;
              FitCompare:  state_q <= var_ok_q ? FitDivide : FitDone;
              FitEstimate: state_q <= FitClaims;
              default: begin
                detect_q <= !(|claim_hit_q);
                state_q  <= FitDone;
              end
            endcase
          end
        end
        FitMulX, FitMulY, FitMulZ, FitMulRate: begin
          step_q <= 3'd1;
          if (mul_done) begin
            step_q <= '0;
            unique case (state_q)
              FitMulX: state_q <= FitMulY;
              FitMulY: state_q <= FitMulZ;
              FitMulZ: state_q <= FitCompare;
              default: state_q <= FitEstimate;
            endcase
          end
        end
        FitDivide: begin
          unique case (step_q)
            3'd0: step_q <= 3'd1;
            3'd1: begin
              if (div_done) begin
                step_q <= 3'd2;
              end
            end
            default: begin
              step_q  <= '0;
              state_q <= FitMulRate;
            end
          endcase
        end
        default: begin
          done_q  <= 1'b1;
          state_q <= FitIdle;
        end
      endcase
      if ((state_q == FitCompare) && (step_q == 3'd2)) begin
        var_ok_q <= (sum_high_q > (ProdW - ProdW / 2 + 1)'(x_q[ProdW-1:ProdW/2]))
                  || ((sum_high_q == (ProdW - ProdW / 2 + 1)'(x_q[ProdW-1:ProdW/2]))
                      && (sum_low_q[ProdW/2-1:0] > x_q[ProdW/2-1:0]));
      end
    end
  end

  assign done_o   = done_q;
  assign detect_o = detect_q;
  assign freq_o   = freq_q;
  assign rate_o   = rate_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_INIT(LookLengthWidth_A, TimeLowW == HalfShift + DtW)

  `TG_ASSERT_IMPL(PushWhenIdle_A, push_i, state_q == FitIdle)
  `TG_ASSERT_IMPL(DrainedAtCentre_A, state_q == FitCentre, !draining)
  `TG_ASSERT_IMPL(CttPositive_A, state_q == FitMulX, ctt_q > '0)
  `TG_ASSERT_IMPL(CddNonNegative_A, state_q == FitMulX, !cdd_q[CenW-1])
  `TG_ASSERT_KNOWN(StateKnown_A, state_q)

endmodule
