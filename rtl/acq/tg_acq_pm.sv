// -----------------------------------------------------------------------------
// tg_acq_pm.sv : PM line-pattern test against Bessel patterns
// -----------------------------------------------------------------------------

module tg_acq_pm
  import tg_pkg::*;
#(
    parameter int unsigned PosW = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         start_i,
    input logic [NumTone-1:0]           tone_valid_i,
    input logic [NumTone-1:0][PosW-1:0] tone_i,
    input logic [NumTone-1:0][    15:0] index_i,
    input logic [4*NumTone:0][    31:0] power_i,
    input logic [4*NumTone:0]           power_valid_i,

    output logic                                 done_o,
    output logic signed [   PosW-1:0]            offset_o,
    output logic        [NumTone-1:0][3:0][14:0] bessel_o
);

  `include "tg_assert.svh"

  localparam int unsigned NumPos = 4 * NumTone + 1;
  localparam int unsigned PosIdxW = $clog2(NumPos);
  localparam int unsigned ToneIdxW = $clog2(NumTone);
  localparam int unsigned AmpW = 16;
  localparam int unsigned SumW = 40;
  localparam int unsigned LogW = 16;
  localparam int unsigned FracBits = 6;
  localparam int unsigned PointMax = 255;
  localparam logic [AmpW-1:0] AmpOne = 16'd32767;

  typedef enum logic [3:0] {
    PmIdle,
    PmBessel,
    PmMax,
    PmHyp,
    PmTone,
    PmSquare,
    PmMac,
    PmNext,
    PmLog,
    PmScore,
    PmDone
  } pm_state_e;

  typedef enum logic [1:0] {
    HypCarrier,
    HypSideband,
    HypPair
  } hyp_kind_e;

  // ===========================================================================
  // Logarithm, 64 steps per octave
  // ===========================================================================

  function automatic logic [FracBits-1:0] log_fraction(logic [FracBits-1:0] f);
    // round(64 log2(1 + f/64)) - f, kept as a correction to the mantissa
    logic [FracBits-1:0] corr;
    unique case (f)
      6'd0, 6'd1, 6'd63: corr = 6'd0;
      6'd2, 6'd3, 6'd59, 6'd60, 6'd61, 6'd62: corr = 6'd1;
      6'd4, 6'd5, 6'd6, 6'd54, 6'd55, 6'd56, 6'd57, 6'd58: corr = 6'd2;
      6'd7, 6'd8, 6'd9, 6'd10, 6'd49, 6'd50, 6'd51, 6'd52, 6'd53: corr = 6'd3;
      6'd11, 6'd12, 6'd13, 6'd14, 6'd15, 6'd43, 6'd44, 6'd45, 6'd46, 6'd47, 6'd48: corr = 6'd4;
      6'd28, 6'd29: corr = 6'd6;
      default: corr = 6'd5;
    endcase
    return corr;
  endfunction

  function automatic logic signed [LogW-1:0] log2_q6(logic [SumW-1:0] value);
    logic [         5:0] exponent;
    logic [FracBits-1:0] fraction;
    exponent = '0;
    for (int i = 0; i < SumW; i++) begin
      if (value[i]) begin
        exponent = 6'(i);
      end
    end
    fraction = FracBits'((value << (6'(SumW - 1) - exponent)) >> (SumW - 1 - FracBits));
    return LogW'({exponent, fraction}) + LogW'(log_fraction(fraction));
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  pm_state_e                              state_q;
  hyp_kind_e                              kind_q;
  logic        [ToneIdxW-1:0]             tone_a_q;
  logic        [ToneIdxW-1:0]             tone_b_q;
  logic        [         1:0]             sign_q;
  logic        [ PosIdxW-1:0]             pos_q;
  logic        [ToneIdxW-1:0]             tone_q;
  logic                                   step_q;
  logic        [  ToneIdxW:0]             bessel_count_q;
  logic        [         4:0]             shift_q;
  logic        [        31:0]             max_q;
  logic        [    AmpW-1:0]             amp_q;
  logic        [  2*AmpW-1:0]             prod_q;
  logic        [    AmpW-1:0]             energy_q;
  logic        [  2*AmpW-1:0]             qe_q;
  logic        [  2*AmpW-1:0]             ee_q;
  logic        [    SumW-1:0]             dot_q;
  logic        [    SumW-1:0]             norm_q;
  logic signed [    LogW-1:0]             score_q;
  logic signed [    LogW-1:0]             log_dot_q;
  logic signed [    LogW-1:0]             log_norm_q;
  logic signed [    LogW-1:0]             best_q;
  logic signed [    PosW-1:0]             best_offset_q;
  logic                                   first_hyp_q;
  logic                                   done_q;
  logic        [ NumTone-1:0][ 3:0][14:0] bessel_q;

  // ===========================================================================
  // Bessel table
  // ===========================================================================

  logic        [         7:0]             point;
  logic        [         3:0][14:0]       bessel_value;
  logic        [        16:0]             point_wide;
  logic        [ToneIdxW-1:0]             bessel_tone;

  assign bessel_tone = ToneIdxW'(bessel_count_q);
  assign point_wide  = (17'(index_i[bessel_tone]) + 17'd64) >> 7;
  assign point       = (point_wide > 17'(PointMax)) ? 8'(PointMax) : point_wide[7:0];

  tg_acq_bessel u_bessel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .point_i(point),
      .value_o(bessel_value)
  );

  // ===========================================================================
  // Hypothesis and line orders
  // ===========================================================================

  logic        [ NumTone-1:0][1:0] hyp_order;
  logic        [ NumTone-1:0]      hyp_neg;
  logic                            hyp_valid;
  logic signed [    PosW-1:0]      hyp_offset;
  logic                            pos_valid;
  logic        [ToneIdxW-1:0]      pos_tone;
  logic                            pos_neg;
  logic                            pos_far;
  logic signed [         3:0]      line_order;
  logic        [         1:0]      line_abs;

  always_comb begin
    hyp_order  = '0;
    hyp_neg    = '0;
    hyp_valid  = 1'b1;
    hyp_offset = '0;
    if (kind_q == HypSideband) begin
      hyp_order[tone_a_q] = 2'd1;
      hyp_neg[tone_a_q]   = sign_q[1];
      hyp_valid           = tone_valid_i[tone_a_q];
      hyp_offset          = sign_q[1] ? -PosW'(tone_i[tone_a_q]) : PosW'(tone_i[tone_a_q]);
    end else if (kind_q == HypPair) begin
      hyp_order[tone_a_q] = 2'd1;
      hyp_neg[tone_a_q] = sign_q[1];
      hyp_order[tone_b_q] = 2'd1;
      hyp_neg[tone_b_q] = sign_q[0];
      hyp_valid = tone_valid_i[tone_a_q] && tone_valid_i[tone_b_q];
      hyp_offset          = PosW'((sign_q[1] ? -PosW'(tone_i[tone_a_q]) : PosW'(tone_i[tone_a_q]))
                                + (sign_q[0] ? -PosW'(tone_i[tone_b_q]) : PosW'(tone_i[tone_b_q])));
    end
  end

  // position 0 is the candidate, 4i+1 to 4i+4 are +F, -F, +2F, -2F of tone i
  assign pos_tone  = (pos_q == '0) ? '0 : ToneIdxW'((pos_q - 1'b1) >> 2);
  assign pos_far   = (pos_q != '0) && ((pos_q - 1'b1) & PosIdxW'(2)) != '0;
  assign pos_neg   = (pos_q != '0) && ((pos_q - 1'b1) & PosIdxW'(1)) != '0;
  assign pos_valid = power_valid_i[pos_q];

  always_comb begin
    line_order = hyp_neg[tone_q] ? -4'(hyp_order[tone_q]) : 4'(hyp_order[tone_q]);
    if ((pos_q != '0) && (pos_tone == tone_q)) begin
      if (pos_neg) begin
        line_order = line_order - (pos_far ? 4'sd2 : 4'sd1);
      end else begin
        line_order = line_order + (pos_far ? 4'sd2 : 4'sd1);
      end
    end
    line_abs = line_order[3] ? 2'(-line_order) : line_order[1:0];
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic [AmpW-1:0] scaled_power;
  logic [AmpW-1:0] q_val_q;
  logic [     5:0] max_bits;
  logic            last_hyp;

  assign scaled_power = AmpW'(power_i[pos_q] >> shift_q);
  assign last_hyp     = (kind_q == HypPair) && (tone_a_q == ToneIdxW'(NumTone - 2))
                      && (tone_b_q == ToneIdxW'(NumTone - 1)) && (sign_q == 2'd3);

  always_comb begin
    max_bits = '0;
    for (int i = 0; i < 32; i++) begin
      if (max_q[i]) begin
        max_bits = 6'(i + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= PmIdle;
      kind_q         <= HypCarrier;
      tone_a_q       <= '0;
      tone_b_q       <= '0;
      sign_q         <= '0;
      pos_q          <= '0;
      tone_q         <= '0;
      step_q         <= 1'b0;
      bessel_count_q <= '0;
      shift_q        <= '0;
      max_q          <= '0;
      best_q         <= '0;
      best_offset_q  <= '0;
      first_hyp_q    <= 1'b0;
      done_q         <= 1'b0;
      amp_q          <= '0;
      dot_q          <= '0;
      ee_q           <= '0;
      energy_q       <= '0;
      log_dot_q      <= '0;
      log_norm_q     <= '0;
      norm_q         <= '0;
      prod_q         <= '0;
      qe_q           <= '0;
      score_q        <= '0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        PmIdle: begin
          if (start_i) begin
            state_q        <= PmBessel;
            bessel_count_q <= '0;
          end
        end

        // one lookup per cycle, result one cycle later
        PmBessel: begin
          bessel_count_q <= bessel_count_q + 1'b1;
          if (bessel_count_q == (ToneIdxW + 1)'(NumTone)) begin
            state_q <= PmMax;
            pos_q   <= '0;
            max_q   <= '0;
          end
        end

        PmMax: begin
          if (pos_valid && (power_i[pos_q] > max_q)) begin
            max_q <= power_i[pos_q];
          end
          if (pos_q == PosIdxW'(NumPos - 1)) begin
            state_q       <= PmHyp;
            kind_q        <= HypCarrier;
            tone_a_q      <= '0;
            tone_b_q      <= '0;
            sign_q        <= '0;
            first_hyp_q   <= 1'b1;
            best_offset_q <= '0;
          end else begin
            pos_q <= pos_q + 1'b1;
          end
        end

        PmHyp: begin
          shift_q <= (max_bits > 6'd16) ? 5'(max_bits - 6'd16) : '0;
          if (!(|tone_valid_i)) begin
            state_q <= PmDone;
          end else if (hyp_valid) begin
            state_q <= PmTone;
            pos_q   <= '0;
            tone_q  <= '0;
            step_q  <= 1'b0;
            dot_q   <= '0;
            norm_q  <= '0;
            amp_q   <= AmpOne;
          end else begin
            state_q <= PmNext;
          end
        end

        PmTone: begin
          if (!pos_valid) begin
            pos_q <= pos_q + 1'b1;
            if (pos_q == PosIdxW'(NumPos - 1)) begin
              state_q <= PmLog;
              step_q  <= 1'b0;
            end
          end else if (!tone_valid_i[tone_q]) begin
            tone_q <= tone_q + 1'b1;
            if (tone_q == ToneIdxW'(NumTone - 1)) begin
              state_q <= PmSquare;
              tone_q  <= '0;
            end
          end else begin
            step_q <= !step_q;
            if (!step_q) begin
              prod_q <= amp_q * {1'b0, bessel_q[tone_q][line_abs]};
            end else begin
              amp_q  <= AmpW'((prod_q + 32'd16384) >> 15);
              tone_q <= tone_q + 1'b1;
              if (tone_q == ToneIdxW'(NumTone - 1)) begin
                state_q <= PmSquare;
                tone_q  <= '0;
              end
            end
          end
        end

        PmSquare: begin
          step_q <= !step_q;
          if (!step_q) begin
            prod_q <= amp_q * amp_q;
          end else begin
            energy_q <= AmpW'((prod_q + 32'd16384) >> 15);
            state_q  <= PmMac;
          end
        end

        PmMac: begin
          step_q <= !step_q;
          if (!step_q) begin
            qe_q <= q_val_q * energy_q;
            ee_q <= energy_q * energy_q;
          end else begin
            dot_q  <= dot_q + SumW'(qe_q);
            norm_q <= norm_q + SumW'(ee_q);
            amp_q  <= AmpOne;
            pos_q  <= pos_q + 1'b1;
            if (pos_q == PosIdxW'(NumPos - 1)) begin
              state_q <= PmLog;
            end else begin
              state_q <= PmTone;
            end
          end
        end

        PmLog: begin
          log_dot_q  <= log2_q6(dot_q);
          log_norm_q <= log2_q6(norm_q);
          step_q     <= 1'b0;
          state_q    <= PmScore;
        end

        PmScore: begin
          step_q <= !step_q;
          if (!step_q) begin
            score_q <= (dot_q == '0) ? -LogW'(1 << (LogW - 1)) :
                LogW'((log_dot_q <<< 1) - log_norm_q);
          end else begin
            first_hyp_q <= 1'b0;
            if (first_hyp_q || (score_q > best_q)) begin
              best_q        <= score_q;
              best_offset_q <= hyp_offset;
            end
            state_q <= PmNext;
          end
        end

        PmNext: begin
          state_q <= PmHyp;
          unique case (kind_q)
            HypCarrier: begin
              kind_q   <= HypSideband;
              tone_a_q <= '0;
              sign_q   <= '0;
            end
            HypSideband: begin
              if (!sign_q[1]) begin
                sign_q <= 2'b10;
              end else if (tone_a_q != ToneIdxW'(NumTone - 1)) begin
                sign_q   <= '0;
                tone_a_q <= tone_a_q + 1'b1;
              end else begin
                kind_q   <= HypPair;
                tone_a_q <= '0;
                tone_b_q <= ToneIdxW'(1);
                sign_q   <= '0;
              end
            end
            default: begin
              if (last_hyp) begin
                state_q <= PmDone;
              end else if (sign_q != 2'd3) begin
                sign_q <= sign_q + 1'b1;
              end else if (tone_b_q != ToneIdxW'(NumTone - 1)) begin
                sign_q   <= '0;
                tone_b_q <= tone_b_q + 1'b1;
              end else begin
                sign_q   <= '0;
                tone_a_q <= tone_a_q + 1'b1;
                tone_b_q <= tone_a_q + ToneIdxW'(2);
              end
            end
          endcase
        end

        default: begin
          done_q  <= 1'b1;
          state_q <= PmIdle;
        end
      endcase
    end
  end

  // position power, registered ahead of its multiply
  always_ff @(posedge clk_i) begin
    q_val_q <= scaled_power;
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == PmBessel) && (bessel_count_q != '0)) begin
      bessel_q[bessel_count_q-1'b1] <= bessel_value;
    end
  end

  assign done_o   = done_q;
  assign offset_o = best_offset_q;
  assign bessel_o = bessel_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(StartWhenIdle_A, start_i, state_q == PmIdle)
  `TG_ASSERT_IMPL(LineOrder_A, state_q == PmTone, (line_order <= 4'sd3) && (line_order >= -4'sd3))
  `TG_ASSERT_KNOWN(StateKnown_A, state_q)

endmodule
