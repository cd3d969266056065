// -----------------------------------------------------------------------------
// tg_sup_fit.sv : sideband pattern fit against Bessel line patterns
// -----------------------------------------------------------------------------

module tg_sup_fit
  import tg_pkg::*;
#(
    parameter int unsigned NumPos = 2 * NumTone + 1,
    parameter int unsigned PowW   = 48
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             start_i,
    // only the enables, indices and frequencies of the tone set are used
    /* verilator lint_off UNUSEDSIGNAL */
    input tone_cfg_t                        tone_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NumPos-1:0][PowW-1:0] pow_i,

    output logic                    done_o,
    output logic                    false_o,
    output logic        [      7:0] code_o,
    output logic signed [FreqW-1:0] step_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned MulW = 34;
  localparam int unsigned MulLat = 4;
  localparam int unsigned ValW = 16;  // normalized powers and table values, Q0.16
  localparam int unsigned XW = 24;  // pattern values, Q0.24
  localparam int unsigned SumW = 28;
  localparam int unsigned ScoreW = 34;
  localparam int unsigned PosW = 4;
  localparam int unsigned MantW = 32;  // num^2 mantissa

  typedef enum logic [4:0] {
    FitIdle       = 5'd0,
    FitMax        = 5'd1,
    FitNorm       = 5'd2,
    FitHyp        = 5'd3,
    FitTone       = 5'd4,
    FitSquare     = 5'd5,
    FitWeight     = 5'd6,
    FitNumA       = 5'd7,
    FitNumB       = 5'd8,
    FitDenA       = 5'd9,
    FitDenB       = 5'd10,
    FitScore      = 5'd11,
    FitCmpA       = 5'd12,
    FitCmpB       = 5'd13,
    FitNext       = 5'd14,
    FitDone       = 5'd15,
    FitLead       = 5'd16,
    FitNormSq     = 5'd17,
    FitCmpLead    = 5'd18,
    FitCmpDecide  = 5'd19,
    FitCarrierSq  = 5'd20,
    FitCarrierRef = 5'd21,
    FitCarrierCmp = 5'd22
  } fit_state_e;

  typedef enum logic [1:0] {
    HypCarrier = 2'd0,
    HypSide    = 2'd1,
    HypCross   = 2'd2
  } hyp_kind_e;

  // ===========================================================================
  // Shared multiplier
  // ===========================================================================

  logic                     issue;
  logic signed [  MulW-1:0] op_a;
  logic signed [  MulW-1:0] op_b;
  logic signed [2*MulW-1:0] mp;
  logic                     mbusy_q;
  logic        [       2:0] mcount_q;
  logic                     mready;

  tg_sup_fit_mul #(
      .MulW(MulW)
  ) u_mul (
      .clk_i (clk_i),
      .op_a_i(op_a),
      .op_b_i(op_b),
      .p_o   (mp)
  );

  assign mready = mbusy_q && mcount_q == '0;

  // ===========================================================================
  // Tables
  // ===========================================================================

  logic [        2:0] tone_q;
  logic [        1:0] order;
  logic [   ValW-1:0] bessel;
  logic [NumTone-1:0] en;

  assign en = tone_i.enable;

  tg_sup_bessel_rom u_bessel (
      .order_i(order),
      .index_i(tone_i.index[tone_q][15:8]),
      .value_o(bessel)
  );

  // ===========================================================================
  // Hypothesis and position
  // ===========================================================================

  fit_state_e                    state_q;
  hyp_kind_e                     kind_q;
  logic       [        2:0]      hj_q;
  logic       [        2:0]      hk_q;
  logic       [        1:0]      hs_q;
  logic       [        3:0]      pair_q;
  logic       [   PosW-1:0]      pos_q;
  logic       [NumTone-1:0][1:0] nvec;  // -1, 0 or +1 per tone, two's complement
  logic                          hyp_valid;
  logic       [        7:0]      code;

  always_comb begin
    nvec      = '0;
    hyp_valid = 1'b1;
    code      = '0;
    unique case (kind_q)
      HypSide: begin
        nvec[hk_q] = hs_q[0] ? 2'b11 : 2'b01;
        hyp_valid  = en[hk_q];
        code       = 8'd1 + {4'd0, hk_q, 1'b0} + 8'(hs_q[0]);
      end
      HypCross: begin
        nvec[hj_q] = hs_q[1] ? 2'b11 : 2'b01;
        nvec[hk_q] = hs_q[0] ? 2'b11 : 2'b01;
        hyp_valid  = en[hj_q] && en[hk_q];
        code       = 8'd16 + {2'd0, pair_q, 2'b00} + 8'(hs_q);
      end
      default: begin
      end
    endcase
  end

  // order of tone t at the current position, |n_t + d_t|
  function automatic logic [1:0] order_at(input logic [1:0] n, input logic [PosW-1:0] pos,
                                          input logic [2:0] t);
    logic signed [2:0] v;
    v = 3'($signed(n));
    if (pos == PosW'(1 + 2 * t)) begin
      v = v + 3'sd1;
    end else if (pos == PosW'(2 + 2 * t)) begin
      v = v - 3'sd1;
    end
    return v[2] ? 2'(-v) : v[1:0];
  endfunction

  assign order = order_at(nvec[tone_q], pos_q, tone_q);

  logic pos_enabled;

  logic [2:0] pos_tone;

  assign pos_tone    = 3'((pos_q - 1'b1) >> 1);
  assign pos_enabled = pos_q == '0 || (pos_q <= PosW'(2 * NumTone) && en[pos_tone[2:0]]);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic        [   PowW-1:0]           max_q;
  logic        [        5:0]           lead_q;
  logic        [ NumPos-1:0][ValW-1:0] w_q;
  logic        [   SumW-1:0]           w1_q;
  logic        [   PosW-1:0]           npos_q;
  logic        [   SumW-1:0]           ww_q;
  logic                                carrier_fit_q;
  logic        [   SumW-1:0]           ww_ref;
  logic        [     XW-1:0]           x_q;
  logic        [ NumPos-1:0][  XW-1:0] e_q;
  logic        [     XW-1:0]           emax_q;
  logic        [        4:0]           eshift_q;
  logic        [     XW-1:0]           xs;
  logic        [   SumW-1:0]           s1_q;
  logic        [   SumW-1:0]           s2_q;
  logic        [   SumW-1:0]           sw_q;
  logic signed [ ScoreW-1:0]           num_q;
  logic signed [ ScoreW-1:0]           den_q;
  logic        [  MantW-1:0]           nsq_q;
  logic        [        6:0]           nexp_q;
  logic        [  MantW-1:0]           best_nsq_q;
  logic        [        6:0]           best_exp_q;
  logic        [ ScoreW-1:0]           best_den_q;
  logic        [ 2*MulW-1:0]           cmp_q;
  logic        [ 2*MulW-1:0]           cmp_b_q;
  logic        [        6:0]           cmp_lead_q;
  logic        [        6:0]           cmp_b_lead_q;
  logic        [  MantW-1:0]           nsq_norm;
  logic                                cmp_greater;
  logic        [        7:0]           lead_a_q;
  logic        [        7:0]           lead_b_q;
  logic                                have_best_q;
  logic        [        7:0]           best_code_q;
  logic        [NumTone-1:0][     1:0] best_n_q;

  function automatic logic [6:0] leading_one(input logic [2*MulW-1:0] value);
    logic [6:0] pos;
    pos = '0;
    for (int i = 0; i < 2 * MulW; i++) begin
      if (value[i]) begin
        pos = 7'(i);
      end
    end
    return pos;
  endfunction

  // running maximum with the current position, for its leading one
  logic [PowW-1:0] max_seen;

  assign max_seen = pos_enabled ? max_q | pow_i[pos_q] : max_q;
  assign xs       = e_q[pos_q] << eshift_q;
  assign ww_ref   = ww_q - (ww_q >> 4);
  assign nsq_norm = MantW'((cmp_q << (7'(2 * MulW - 1) - cmp_lead_q)) >> (2 * MulW - MantW));

  // the normalized products compared in two halves
  localparam int unsigned CmpHalfW = MulW;

  logic cmp_high_greater;
  logic cmp_high_equal;
  logic cmp_low_greater;

  assign cmp_high_greater = cmp_q[2*MulW-1:CmpHalfW] > cmp_b_q[2*MulW-1:CmpHalfW];
  assign cmp_high_equal   = cmp_q[2*MulW-1:CmpHalfW] == cmp_b_q[2*MulW-1:CmpHalfW];
  assign cmp_low_greater  = cmp_q[CmpHalfW-1:0] > cmp_b_q[CmpHalfW-1:0];
  assign cmp_greater      = cmp_high_greater || (cmp_high_equal && cmp_low_greater);

  // Operands of the state's product, issued while the multiplier is free.
  // Between issues the last operands are held, so that the product stays
  // valid after its result cycle as the single multiplier's did.
  logic signed [MulW-1:0] op_a_q;
  logic signed [MulW-1:0] op_b_q;

  always_ff @(posedge clk_i) begin
    op_a_q <= op_a;
    op_b_q <= op_b;
  end

  always_comb begin
    issue = 1'b0;
    op_a  = op_a_q;
    op_b  = op_b_q;
    if (!mbusy_q) begin
      unique case (state_q)
        FitTone: begin
          if (pos_enabled && tone_q != 3'(NumTone) && en[tone_q]) begin
            issue = 1'b1;
            op_a  = MulW'(x_q);
            op_b  = MulW'(bessel);
          end
        end
        FitSquare: begin
          if (pos_enabled) begin
            issue = 1'b1;
            op_a  = MulW'(xs);
            op_b  = MulW'(xs);
          end
        end
        FitWeight: begin
          issue = 1'b1;
          op_a  = MulW'(xs);
          op_b  = MulW'(w_q[pos_q]);
        end
        FitCarrierSq: begin
          issue = 1'b1;
          op_a  = MulW'(sw_q);
          op_b  = MulW'(sw_q);
        end
        FitCarrierRef: begin
          issue = 1'b1;
          op_a  = MulW'(s2_q);
          op_b  = MulW'(ww_ref);
        end
        FitNumA: begin
          issue = 1'b1;
          op_a  = MulW'(npos_q);
          op_b  = MulW'(sw_q);
        end
        FitNumB: begin
          issue = 1'b1;
          op_a  = MulW'(w1_q);
          op_b  = MulW'(s1_q);
        end
        FitDenA: begin
          issue = 1'b1;
          op_a  = MulW'(npos_q);
          op_b  = MulW'(s2_q);
        end
        FitDenB: begin
          issue = 1'b1;
          op_a  = MulW'(s1_q);
          op_b  = MulW'(s1_q);
        end
        FitScore: begin
          if (num_q > 0 && den_q > 0) begin
            issue = 1'b1;
            op_a  = MulW'(num_q);
            op_b  = MulW'(num_q);
          end
        end
        FitCmpA: begin
          issue = 1'b1;
          op_a  = MulW'(nsq_q);
          op_b  = MulW'(best_den_q);
        end
        FitCmpB: begin
          issue = 1'b1;
          op_a  = MulW'(best_nsq_q);
          op_b  = MulW'(den_q);
        end
        default: begin
        end
      endcase
    end
  end

  // advance to the next hypothesis in code order
  logic            last_hyp;
  hyp_kind_e       kind_next;
  logic      [2:0] hj_next;
  logic      [2:0] hk_next;
  logic      [1:0] hs_next;

  always_comb begin
    kind_next = kind_q;
    hj_next   = hj_q;
    hk_next   = hk_q;
    hs_next   = hs_q;
    last_hyp  = 1'b0;
    unique case (kind_q)
      HypCarrier: begin
        kind_next = HypSide;
        hk_next   = '0;
        hs_next   = '0;
      end
      HypSide: begin
        if (hs_q == 2'd0) begin
          hs_next = 2'd1;
        end else if (hk_q != 3'(NumTone - 1)) begin
          hs_next = 2'd0;
          hk_next = hk_q + 1'b1;
        end else begin
          kind_next = HypCross;
          hj_next   = 3'd0;
          hk_next   = 3'd1;
          hs_next   = 2'd0;
        end
      end
      default: begin
        if (hs_q != 2'd3) begin
          hs_next = hs_q + 1'b1;
        end else if (hk_q != 3'(NumTone - 1)) begin
          hs_next = 2'd0;
          hk_next = hk_q + 1'b1;
        end else if (hj_q != 3'(NumTone - 2)) begin
          hs_next = 2'd0;
          hj_next = hj_q + 1'b1;
          hk_next = hj_q + 3'd2;
        end else begin
          last_hyp = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FitIdle;
      mbusy_q     <= 1'b0;
      mcount_q    <= '0;
      done_o      <= 1'b0;
      false_o     <= 1'b0;
      code_o      <= '0;
      have_best_q <= 1'b0;
      kind_q      <= HypCarrier;
    end else begin
      done_o <= 1'b0;
      if (issue) begin
        mbusy_q  <= 1'b1;
        mcount_q <= 3'(MulLat);
      end else if (mbusy_q && mcount_q != '0) begin
        mcount_q <= mcount_q - 1'b1;
      end
      unique case (state_q)
        FitIdle: begin
          if (start_i) begin
            state_q       <= FitMax;
            pos_q         <= '0;
            max_q         <= '0;
            have_best_q   <= 1'b0;
            carrier_fit_q <= 1'b0;
            best_code_q   <= '0;
            best_n_q      <= '0;
          end
        end

        // largest enabled power sets the normalization
        FitMax: begin
          if (pos_enabled && pow_i[pos_q] > max_q) begin
            max_q <= pow_i[pos_q];
          end
          pos_q <= pos_q + 1'b1;
          if (pos_q == PosW'(NumPos - 1)) begin
            state_q <= FitNorm;
            pos_q   <= '0;
            npos_q  <= '0;
          end
          lead_q <= 6'(leading_one((2 * MulW)'(max_seen)));
        end

        FitNorm: begin
          if (pos_enabled) begin
            npos_q <= npos_q + 1'b1;
          end
          pos_q <= pos_q + 1'b1;
          if (pos_q == PosW'(NumPos - 1)) begin
            state_q <= FitHyp;
            kind_q  <= HypCarrier;
            hj_q    <= '0;
            hk_q    <= '0;
            hs_q    <= '0;
            pair_q  <= '0;
          end
        end

        FitHyp: begin
          if (hyp_valid) begin
            state_q <= FitTone;
            pos_q   <= '0;
            tone_q  <= '0;
            x_q     <= XW'((1 << XW) - 1);
            emax_q  <= '0;
            s1_q    <= '0;
            s2_q    <= '0;
            sw_q    <= '0;
          end else begin
            state_q <= FitNext;
          end
        end

        // pattern value per position, product of J^2 over the enabled tones
        FitTone: begin
          if (!pos_enabled) begin
            pos_q <= pos_q + 1'b1;
            if (pos_q == PosW'(NumPos - 1)) begin
              state_q <= FitLead;
            end
          end else if (tone_q == 3'(NumTone)) begin
            emax_q <= emax_q | x_q;
            x_q    <= XW'((1 << XW) - 1);
            tone_q <= '0;
            pos_q  <= pos_q + 1'b1;
            if (pos_q == PosW'(NumPos - 1)) begin
              state_q <= FitLead;
            end
          end else if (!en[tone_q]) begin
            tone_q <= tone_q + 1'b1;
          end else if (mready) begin
            mbusy_q <= 1'b0;
            x_q     <= XW'(mp >> ValW);
            tone_q  <= tone_q + 1'b1;
          end
        end

        // scale the pattern so that its largest value has its top bit set,
        // which keeps the score precise for weak patterns
        FitLead: begin
          eshift_q <= 5'(XW - 1) - 5'(leading_one((2 * MulW)'(emax_q)));
          pos_q    <= '0;
          state_q  <= FitSquare;
        end

        FitSquare: begin
          if (!pos_enabled) begin
            pos_q <= pos_q + 1'b1;
            if (pos_q == PosW'(NumPos - 1)) begin
              state_q <= (kind_q == HypCarrier) ? FitCarrierSq : FitNumA;
            end
          end else if (mready) begin
            mbusy_q <= 1'b0;
            s1_q    <= s1_q + SumW'(xs);
            s2_q    <= s2_q + SumW'(mp >> XW);
            state_q <= FitWeight;
          end
        end

        FitWeight: begin
          if (mready) begin
            mbusy_q <= 1'b0;
            sw_q    <= sw_q + SumW'(mp >> ValW);
            pos_q   <= pos_q + 1'b1;
            if (pos_q != PosW'(NumPos - 1)) begin
              state_q <= FitSquare;
            end else begin
              state_q <= (kind_q == HypCarrier) ? FitCarrierSq : FitNumA;
            end
          end
        end

        // The centred score below removes a common floor, so near 1.4 rad,
        // where the carrier pattern is almost flat, noise alone can make a
        // first sideband win. The carrier is kept when its pattern scaled
        // alone explains 15/16 of the measured power, Sw^2 >= 15/16 S2 Ww.
        FitCarrierSq: begin
          if (mready) begin
            mbusy_q <= 1'b0;
            cmp_q   <= $unsigned(mp);
            state_q <= FitCarrierRef;
          end
        end

        FitCarrierRef: begin
          if (mready) begin
            mbusy_q <= 1'b0;
            cmp_b_q <= $unsigned(mp);
            state_q <= FitCarrierCmp;
          end
        end

        // S2 Ww is at least 2^44, so the low 20 bits of both are dropped
        FitCarrierCmp: begin
          carrier_fit_q <= cmp_q[2*MulW-1-:48] >= cmp_b_q[2*MulW-1-:48];
          state_q       <= FitNumA;
        end

        // centred correlation, num = P Sw - W1 S1, den = P S2 - S1^2
        FitNumA: begin
          if (mready) begin
            mbusy_q <= 1'b0;
            num_q   <= ScoreW'(mp);
            state_q <= FitNumB;
          end
        end

        FitNumB: begin
          if (mready) begin
            mbusy_q <= 1'b0;
            num_q   <= num_q - ScoreW'(mp >> ValW);
            state_q <= FitDenA;
          end
        end

        FitDenA: begin
          if (mready) begin
            mbusy_q <= 1'b0;
            den_q   <= ScoreW'(mp);
            state_q <= FitDenB;
          end
        end

        FitDenB: begin
          if (mready) begin
            mbusy_q <= 1'b0;
            den_q   <= den_q - ScoreW'(mp >> XW);
            state_q <= FitScore;
          end
        end

        // num^2 kept as a normalized mantissa and exponent
        FitScore: begin
          if (num_q <= 0 || den_q <= 0) begin
            state_q <= FitNext;
          end else if (mready) begin
            mbusy_q    <= 1'b0;
            cmp_q      <= $unsigned(mp);
            cmp_lead_q <= leading_one(mp);
            state_q    <= FitNormSq;
          end
        end

        FitNormSq: begin
          nsq_q   <= nsq_norm;
          nexp_q  <= cmp_lead_q;
          state_q <= have_best_q ? FitCmpA : FitNext;
          if (!have_best_q) begin
            have_best_q <= 1'b1;
            best_nsq_q  <= nsq_norm;
            best_exp_q  <= cmp_lead_q;
            best_den_q  <= ScoreW'(den_q);
            best_code_q <= code;
            best_n_q    <= nvec;
          end
        end

        // num^2 / den > best, by cross-multiplication of the mantissas
        FitCmpA: begin
          if (mready) begin
            mbusy_q    <= 1'b0;
            cmp_q      <= $unsigned(mp);
            cmp_lead_q <= leading_one(mp);
            state_q    <= FitCmpB;
          end
        end

        FitCmpB: begin
          if (mready) begin
            mbusy_q      <= 1'b0;
            cmp_b_q      <= $unsigned(mp);
            cmp_b_lead_q <= leading_one(mp);
            state_q      <= FitCmpLead;
          end
        end

        FitCmpLead: begin
          lead_a_q <= 8'(cmp_lead_q) + 8'(nexp_q);
          lead_b_q <= 8'(cmp_b_lead_q) + 8'(best_exp_q);
          cmp_q    <= cmp_q << (7'(2 * MulW - 1) - cmp_lead_q);
          cmp_b_q  <= cmp_b_q << (7'(2 * MulW - 1) - cmp_b_lead_q);
          state_q  <= FitCmpDecide;
        end

        FitCmpDecide: begin
          state_q <= FitNext;
          if (lead_a_q > lead_b_q || (lead_a_q == lead_b_q && cmp_greater)) begin
            best_nsq_q  <= nsq_q;
            best_exp_q  <= nexp_q;
            best_den_q  <= ScoreW'(den_q);
            best_code_q <= code;
            best_n_q    <= nvec;
          end
        end

        FitNext: begin
          if (last_hyp) begin
            state_q <= FitDone;
          end else begin
            state_q <= FitHyp;
            kind_q  <= kind_next;
            hj_q    <= hj_next;
            hk_q    <= hk_next;
            hs_q    <= hs_next;
            if (kind_q == HypCross && hs_q == 2'd3) begin
              pair_q <= pair_q + 1'b1;
            end
          end
        end

        FitDone: begin
          state_q <= FitIdle;
          done_o  <= 1'b1;
          false_o <= have_best_q && best_code_q != '0 && !carrier_fit_q;
          code_o  <= best_code_q;
        end

        default: state_q <= FitIdle;
      endcase
    end
  end

  // pattern values, zero at disabled positions
  for (genvar p = 0; p < NumPos; p++) begin : g_pattern
    always_ff @(posedge clk_i) begin
      if (state_q == FitTone && pos_q == PosW'(p)) begin
        if (!pos_enabled) begin
          e_q[p] <= '0;
        end else if (tone_q == 3'(NumTone)) begin
          e_q[p] <= x_q;
        end
      end
    end
  end

  // ===========================================================================
  // Measured power sum of squares, Q0.24
  // ===========================================================================

  logic norm_busy;

  tg_sup_fit_norm #(
      .NumPos(NumPos),
      .PowW  (PowW),
      .ValW  (ValW),
      .SumW  (SumW),
      .PosW  (PosW)
  ) u_norm (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (state_q == FitMax),
      .take_i   (state_q == FitNorm),
      .enabled_i(pos_enabled),
      .pos_i    (pos_q),
      .pow_i    (pow_i[pos_q]),
      .lead_i   (lead_q),
      .w_o      (w_q),
      .w1_o     (w1_q),
      .ww_o     (ww_q),
      .busy_o   (norm_busy)
  );

  // ===========================================================================
  // Implied step, minus the offset of the fitted line
  // ===========================================================================

  // The fit keeps its result for two cycles before done_o, which covers the
  // two stages of the step.
  tg_sup_fit_step u_step (
      .clk_i (clk_i),
      .n_i   (best_n_q),
      .freq_i(tone_i.freq),
      .step_o(step_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_no_restart, !(start_i && state_q != FitIdle))
  `TG_ASSERT(a_squares_settled, state_q != FitCarrierRef || !norm_busy)
  `TG_ASSERT_KNOWN(a_state_known, state_q)

endmodule
