// -----------------------------------------------------------------------------
// tg_acq_fit.sv : M-window, trend fit and variance test
// -----------------------------------------------------------------------------

module tg_acq_fit
  import tg_pkg::*;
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
  localparam int unsigned StampW = 24;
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
  localparam int unsigned ClaimBins = 4;
  localparam logic signed [NcoFreqW:0] ClaimSpan = (NcoFreqW + 1)'(ClaimBins << 22);

  typedef struct packed {
    logic signed [NcoFreqW-1:0] freq;
    logic [StampW-1:0]          stamp;
    logic                       flag;
  } entry_t;

  typedef enum logic [3:0] {
    FitIdle,
    FitCheck,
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
  // Windows
  // ===========================================================================

  entry_t [NumChan-1:0][Depth-1:0] entry_q;
  logic   [NumChan-1:0][   IdxW:0] count_q;
  entry_t                          entry_new;

  assign entry_new.freq  = freq_i;
  assign entry_new.stamp = start_time_i[StampLsb+:StampW];
  assign entry_new.flag  = flag_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int c = 0; c < NumChan; c++) begin
        if (clear_i[c]) begin
          count_q[c] <= '0;
        end else if (push_i && (chan_i == ChanW'(c)) && (count_q[c] != (IdxW + 1)'(Depth))) begin
          count_q[c] <= count_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : gen_window
    always_ff @(posedge clk_i) begin
      if (push_i && (chan_i == ChanW'(c))) begin
        entry_q[c] <= {entry_q[c][Depth-2:0], entry_new};
      end
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  fit_state_e             state_q;
  logic       [ChanW-1:0] chan_q;
  logic                   m8_q;
  logic       [   IdxW:0] index_q;
  logic       [      2:0] step_q;
  logic       [   IdxW:0] window;
  logic                   all_flags;
  logic       [  DtW-1:0] half_look_q;
  logic       [     15:0] var_thr_q;

  assign window = m8_q ? (IdxW + 1)'(8) : (IdxW + 1)'(4);

  always_comb begin
    all_flags = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      if ((IdxW + 1)'(i) < window) begin
        all_flags = all_flags && entry_q[chan_q][i].flag;
      end
    end
  end

  // per-entry samples, newest entry 0 is the reference
  logic signed [NcoFreqW-1:0] cur_freq;
  logic signed [NcoFreqW-1:0] ref_freq;
  logic        [  StampW-1:0] cur_stamp;
  logic        [  StampW-1:0] ref_stamp;
  logic signed [NcoFreqW-1:0] freq_diff;
  logic        [  StampW-1:0] stamp_diff;
  logic signed [   SampW-1:0] d_val;
  logic signed [   SampW-1:0] t_val;

  function automatic logic signed [SampW-1:0] sat15(logic signed [NcoFreqW-1:0] value);
    if (value > NcoFreqW'(16383)) begin
      return SampW'(16383);
    end else if (value < -NcoFreqW'(16384)) begin
      return -SampW'(16384);
    end
    return SampW'(value);
  endfunction

  assign cur_freq   = entry_q[chan_q][index_q[IdxW-1:0]].freq;
  assign ref_freq   = entry_q[chan_q][0].freq;
  assign cur_stamp  = entry_q[chan_q][index_q[IdxW-1:0]].stamp;
  assign ref_stamp  = entry_q[chan_q][0].stamp;
  assign freq_diff  = cur_freq - ref_freq;
  assign stamp_diff = cur_stamp - ref_stamp;
  assign d_val      = sat15(freq_diff >>> PosLsb);
  assign t_val      = sat15(NcoFreqW'(signed'(stamp_diff)));

  logic signed [      SampW-1:0] d_q;
  logic signed [      SampW-1:0] t_q;
  logic                          sample_valid_q;
  logic                          product_valid_q;
  logic signed [    2*SampW-1:0] tt_q;
  logic signed [    2*SampW-1:0] dd_q;
  logic signed [    2*SampW-1:0] td_q;
  logic signed [       SumW-1:0] st_q;
  logic signed [       SumW-1:0] sd_q;
  logic signed [     SqSumW-1:0] stt_q;
  logic signed [     SqSumW-1:0] sdd_q;
  logic signed [     SqSumW-1:0] std_q;
  logic signed [     2*SumW-1:0] st2_q;
  logic signed [     2*SumW-1:0] sd2_q;
  logic signed [     2*SumW-1:0] stsd_q;
  logic signed [       CenW-1:0] ctt_q;
  logic signed [       CenW-1:0] cdd_q;
  logic signed [       CenW-1:0] ctd_q;
  logic        [      ProdW-1:0] x_q;
  logic        [      ProdW-1:0] y_q;
  logic        [      ProdW-1:0] z_q;
  logic        [      ProdW/2:0] sum_low_q;
  logic        [ProdW-ProdW/2:0] sum_high_q;
  logic                          var_ok_q;
  logic signed [      RateW-1:0] rate_q;
  logic signed [           47:0] drift_q;
  logic signed [           48:0] offset_q;
  logic signed [      FreqW+1:0] estimate_q;
  logic signed [      FreqW-1:0] freq_q;
  logic                          detect_q;
  logic                          done_q;

  // shared sequential units
  logic                          mul_start;
  logic signed [       CenW-1:0] mul_a;
  logic        [        DtW-1:0] mul_b;
  logic                          mul_done;
  logic signed [   CenW+DtW-1:0] mul_product;
  logic                          div_start;
  logic        [      DivNW-1:0] div_dividend;
  logic                          div_done;
  logic        [      DivNW-1:0] div_quotient;

  logic        [       CenW-1:0] ctd_abs;
  logic        [        DtW-1:0] dt_ticks;
  logic signed [       SumW+4:0] tbar;

  assign ctd_abs  = ctd_q[CenW-1] ? CenW'(-ctd_q) : CenW'(ctd_q);
  assign tbar     = ((SumW + 5)'(st_q) <<< 4) >>> (m8_q ? 3 : 2);
  assign dt_ticks = half_look_q - DtW'(tbar);

  always_comb begin
    mul_start = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    unique case (state_q)
      FitMulX: begin
        mul_a = cdd_q;
        mul_b = DtW'(ctt_q);
      end
      FitMulY: begin
        mul_a = CenW'(ctd_abs);
        mul_b = DtW'(ctd_abs);
      end
      FitMulZ: begin
        mul_a = CenW'({var_thr_q, 6'd0}) >> (m8_q ? 0 : 2);
        mul_b = DtW'(ctt_q);
      end
      FitMulRate: begin
        mul_a = CenW'(rate_q);
        mul_b = dt_ticks;
      end
      default: begin
      end
    endcase
    mul_start = (step_q == 3'd0) && ((state_q == FitMulX) || (state_q == FitMulY)
                                  || (state_q == FitMulZ) || (state_q == FitMulRate));
  end

  assign div_start    = (state_q == FitDivide) && (step_q == 3'd0);
  assign div_dividend = DivNW'(ctd_abs) << RateShift;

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

  // claim check on the estimate
  logic        [NumChan-1:0] claim_hit;
  logic signed [ NcoFreqW:0] claim_diff[NumChan];

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      claim_diff[c] = (NcoFreqW + 1)'(freq_q >>> FreqFracW) - (NcoFreqW + 1)'(claim_i[c].freq);
      claim_hit[c]  = claim_i[c].valid && (ChanW'(c) != chan_q)
                    && (claim_diff[c] <= ClaimSpan)
                    && (claim_diff[c] >= -ClaimSpan);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= FitIdle;
      chan_q          <= '0;
      m8_q            <= 1'b0;
      index_q         <= '0;
      step_q          <= '0;
      sample_valid_q  <= 1'b0;
      product_valid_q <= 1'b0;
      detect_q        <= 1'b0;
      done_q          <= 1'b0;
      var_ok_q        <= 1'b0;
    end else begin
      done_q          <= 1'b0;
      sample_valid_q  <= (state_q == FitSums) && (index_q < window);
      product_valid_q <= sample_valid_q;
      unique case (state_q)
        FitIdle: begin
          if (push_i) begin
            state_q  <= FitCheck;
            chan_q   <= chan_i;
            m8_q     <= m8_i;
            detect_q <= 1'b0;
          end
        end
        FitCheck: begin
          index_q <= '0;
          step_q  <= '0;
          if ((count_q[chan_q] >= window) && all_flags) begin
            state_q <= FitSums;
          end else begin
            state_q <= FitDone;
          end
        end
        FitSums: begin
          if (index_q < window) begin
            index_q <= index_q + 1'b1;
          end else if (!sample_valid_q && !product_valid_q) begin
            state_q <= FitCentre;
          end
        end
        FitCentre, FitCompare, FitEstimate: begin
          step_q <= step_q + 1'b1;
          if (step_q == 3'd3) begin
            step_q <= '0;
            unique case (state_q)
              FitCentre: state_q <= (ctt_q > '0) ? FitMulX : FitDone;
              FitCompare: state_q <= var_ok_q ? FitDivide : FitDone;
              default: state_q <= FitClaims;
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
          step_q <= 3'd1;
          if (div_done) begin
            step_q  <= '0;
            state_q <= FitMulRate;
          end
        end
        FitClaims: begin
          detect_q <= !(|claim_hit);
          state_q  <= FitDone;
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

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (push_i && (state_q == FitIdle)) begin
      half_look_q <= DtW'((end_time_i - start_time_i) >> HalfShift);
      var_thr_q   <= var_thr_i;
    end

    // sums over the window
    d_q  <= d_val;
    t_q  <= t_val;
    tt_q <= t_q * t_q;
    dd_q <= d_q * d_q;
    td_q <= t_q * d_q;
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
        stt_q <= stt_q + SqSumW'(tt_q);
        sdd_q <= sdd_q + SqSumW'(dd_q);
        std_q <= std_q + SqSumW'(td_q);
      end
    end

    // centred sums
    if ((state_q == FitCentre) && (step_q == 3'd0)) begin
      st2_q  <= st_q * st_q;
      sd2_q  <= sd_q * sd_q;
      stsd_q <= st_q * sd_q;
    end
    if ((state_q == FitCentre) && (step_q == 3'd1)) begin
      ctt_q <= (CenW'(stt_q) <<< (m8_q ? 3 : 2)) - CenW'(st2_q);
      cdd_q <= (CenW'(sdd_q) <<< (m8_q ? 3 : 2)) - CenW'(sd2_q);
      ctd_q <= (CenW'(std_q) <<< (m8_q ? 3 : 2)) - CenW'(stsd_q);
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

    // rate
    if (div_done) begin
      if (div_quotient > DivNW'({1'b0, {(RateW - 1) {1'b1}}})) begin
        rate_q <= ctd_q[CenW-1] ? {1'b1, {(RateW - 1) {1'b0}}} : {1'b0, {(RateW - 1) {1'b1}}};
      end else begin
        rate_q <= ctd_q[CenW-1] ? -RateW'(div_quotient) : RateW'(div_quotient);
      end
    end

    // estimate at the end of the look
    if (mul_done && (state_q == FitMulRate)) begin
      if (mul_product > (CenW + DtW)'(48'sh7fff_ffff_ffff)) begin
        drift_q <= 48'sh7fff_ffff_ffff;
      end else if (mul_product < -(CenW + DtW)'(48'sh7fff_ffff_ffff)) begin
        drift_q <= -48'sh7fff_ffff_ffff;
      end else begin
        drift_q <= 48'(mul_product);
      end
    end
    if ((state_q == FitEstimate) && (step_q == 3'd0)) begin
      offset_q <= 49'(drift_q) + ((49'(sd_q) <<< MeanShift) >>> (m8_q ? 3 : 2));
    end
    if ((state_q == FitEstimate) && (step_q == 3'd1)) begin
      estimate_q <= {
        (FreqW + 2 - FreqFracW)'(ref_freq) + (FreqW + 2 - FreqFracW)'(offset_q >>> FreqFracW),
        offset_q[FreqFracW-1:0]
      };
    end
    if ((state_q == FitEstimate) && (step_q == 3'd2)) begin
      if (estimate_q[FreqW+1:FreqW-1] == '0 || estimate_q[FreqW+1:FreqW-1] == '1) begin
        freq_q <= FreqW'(estimate_q);
      end else begin
        freq_q <= estimate_q[FreqW+1] ? {1'b1, {(FreqW - 1) {1'b0}}} : {1'b0, {(FreqW - 1) {1'b1}}};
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

  `TG_ASSERT_IMPL(PushWhenIdle_A, push_i, state_q == FitIdle)
  `TG_ASSERT_IMPL(CttPositive_A, state_q == FitMulX, ctt_q > '0)
  `TG_ASSERT_IMPL(CddNonNegative_A, state_q == FitMulX, !cdd_q[CenW-1])
  `TG_ASSERT_KNOWN(StateKnown_A, state_q)

endmodule
