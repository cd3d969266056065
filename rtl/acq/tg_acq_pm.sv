// -----------------------------------------------------------------------------
// tg_acq_pm.sv : PM line-pattern fit against Bessel patterns
// -----------------------------------------------------------------------------

module tg_acq_pm
  import tg_pkg::*;
#(
    parameter int unsigned PosW   = 14,
    parameter int unsigned NumPos = 4 * NumTone + 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                 start_i,
    input logic [        NumTone-1:0]           tone_valid_i,
    input logic [        NumTone-1:0][PosW-1:0] tone_i,
    input logic [        NumTone-1:0][    15:0] index_i,
    input logic                                 pair_valid_i,
    input logic [$clog2(NumTone)-1:0]           pair_low_i,
    input logic [$clog2(NumTone)-1:0]           pair_high_i,
    input logic [         NumPos-1:0][    31:0] power_i,
    input logic [         NumPos-1:0]           power_valid_i,
    input logic [               31:0]           floor_i,

    output logic                                 done_o,
    output logic signed [   PosW-1:0]            offset_o,
    output logic                                 short_o,
    output logic        [NumTone-1:0][3:0][14:0] bessel_o
);

  `include "tg_assert.svh"

  localparam int unsigned PosIdxW = $clog2(NumPos);
  localparam int unsigned ToneIdxW = $clog2(NumTone);
  localparam int unsigned AmpW = 16;
  localparam int unsigned DiffW = 35;
  localparam int unsigned SumW = 40;
  localparam int unsigned LogW = 16;
  localparam int unsigned FracBits = 6;
  localparam int unsigned PointMax = 255;
  localparam int unsigned MinKept = 3;
  localparam int unsigned FirstPair = 4 * NumTone + 1;
  localparam logic [AmpW-1:0] AmpOne = 16'd32767;

  typedef enum logic [3:0] {
    PmIdle,
    PmBessel,
    PmFloor,
    PmShift,
    PmScale,
    PmHyp,
    PmPos,
    PmSelect,
    PmTone,
    PmSquare,
    PmMac,
    PmAdd,
    PmLog,
    PmScore,
    PmNext,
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

  pm_state_e                                  state_q;
  hyp_kind_e                                  kind_q;
  logic        [ToneIdxW-1:0]                 tone_a_q;
  logic        [ToneIdxW-1:0]                 tone_b_q;
  logic        [         1:0]                 sign_q;
  logic        [ PosIdxW-1:0]                 pos_q;
  logic        [ToneIdxW-1:0]                 tone_q;
  logic        [  ToneIdxW:0]                 bessel_count_q;
  logic        [   PosIdxW:0]                 kept_q;
  logic        [         4:0]                 shift_q;
  logic        [   DiffW-1:0]                 max_q;
  logic        [        31:0]                 power_sel_q;
  logic                                       sel_valid_q;
  logic        [  NumPos-1:0][AmpW-1:0]       q_q;
  logic signed [    AmpW-1:0]                 q_sel_q;
  logic        [ NumTone-1:0][     1:0]       hyp_abs_q;
  logic        [ NumTone-1:0]                 hyp_neg_q;
  logic signed [    PosW-1:0]                 hyp_offset_q;
  logic        [ NumTone-1:0][     2:0]       pos_vec_q;
  logic        [ NumTone-1:0][    14:0]       line_q;
  logic        [    AmpW-1:0]                 amp_q;
  logic        [    AmpW-1:0]                 energy_q;
  logic signed [    2*AmpW:0]                 qe_q;
  logic        [  2*AmpW-1:0]                 ee_q;
  logic signed [    SumW-1:0]                 dot_q;
  logic        [    SumW-1:0]                 norm_q;
  logic signed [    LogW-1:0]                 log_dot_q;
  logic signed [    LogW-1:0]                 log_norm_q;
  logic signed [    LogW-1:0]                 best_q;
  logic signed [    PosW-1:0]                 best_offset_q;
  logic                                       first_hyp_q;
  logic                                       done_q;
  logic                                       short_q;
  logic        [ NumTone-1:0][     3:0][14:0] bessel_q;

  // ===========================================================================
  // Bessel table
  // ===========================================================================

  logic        [         7:0]                 point;
  logic        [         3:0][    14:0]       bessel_value;
  logic        [        16:0]                 point_wide;
  logic        [ToneIdxW-1:0]                 bessel_tone;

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
  // Hypothesis vector
  // ===========================================================================

  logic        [NumTone-1:0][1:0] hyp_abs;
  logic        [NumTone-1:0]      hyp_neg;
  logic                           hyp_valid;
  logic signed [   PosW-1:0]      hyp_offset;
  logic signed [   PosW-1:0]      offset_a;
  logic signed [   PosW-1:0]      offset_b;

  assign offset_a = sign_q[1] ? -PosW'(tone_i[tone_a_q]) : PosW'(tone_i[tone_a_q]);
  assign offset_b = sign_q[0] ? -PosW'(tone_i[tone_b_q]) : PosW'(tone_i[tone_b_q]);

  always_comb begin
    hyp_abs    = '0;
    hyp_neg    = '0;
    hyp_valid  = 1'b1;
    hyp_offset = '0;
    if (kind_q == HypSideband) begin
      hyp_abs[tone_a_q] = 2'd1;
      hyp_neg[tone_a_q] = sign_q[1];
      hyp_valid         = tone_valid_i[tone_a_q];
      hyp_offset        = offset_a;
    end else if (kind_q == HypPair) begin
      hyp_abs[tone_a_q] = 2'd1;
      hyp_neg[tone_a_q] = sign_q[1];
      hyp_abs[tone_b_q] = 2'd1;
      hyp_neg[tone_b_q] = sign_q[0];
      hyp_valid         = tone_valid_i[tone_a_q] && tone_valid_i[tone_b_q];
      hyp_offset        = PosW'(offset_a + offset_b);
    end
  end

  // ===========================================================================
  // Position vector
  // ===========================================================================

  // 4i+1 to 4i+4 are +F, -F, +2F, -2F of tone i, then the pair positions
  // (+,+), (-,-), (+,-), (-,+)
  logic [NumTone-1:0][2:0] pos_vec;
  logic [PosIdxW-1:0]      pos_rel;
  logic [        1:0]      pair_rel;

  assign pos_rel  = PosIdxW'(pos_q - 1'b1);
  assign pair_rel = 2'(pos_q - PosIdxW'(FirstPair));

  always_comb begin
    pos_vec = '0;
    if (pos_q >= PosIdxW'(FirstPair)) begin
      pos_vec[pair_low_i]  = pair_rel[0] ? 3'b111 : 3'b001;
      pos_vec[pair_high_i] = (pair_rel[0] ^ pair_rel[1]) ? 3'b111 : 3'b001;
    end else if (pos_q != '0) begin
      unique case (pos_rel[1:0])
        2'd0: pos_vec[pos_rel>>2] = 3'b001;
        2'd1: pos_vec[pos_rel>>2] = 3'b111;
        2'd2: pos_vec[pos_rel>>2] = 3'b010;
        default: pos_vec[pos_rel>>2] = 3'b110;
      endcase
    end
  end

  // line amplitudes of every tone at this position and hypothesis
  logic [NumTone-1:0][14:0] line_value;

  always_comb begin
    for (int t = 0; t < NumTone; t++) begin
      logic signed [3:0] order;
      logic        [1:0] order_abs;
      order = (hyp_neg_q[t] ? -4'(hyp_abs_q[t]) : 4'(hyp_abs_q[t])) + 4'(signed'(pos_vec_q[t]));
      order_abs = order[3] ? 2'(-order) : order[1:0];
      line_value[t] = bessel_q[t][order_abs];
    end
  end

  // ===========================================================================
  // Floor-reduced powers
  // ===========================================================================

  logic signed [DiffW-1:0] reduced;
  logic        [DiffW-1:0] reduced_abs;
  logic        [      5:0] max_bits;
  logic signed [DiffW-1:0] scaled;
  logic        [DiffW-2:0] floor_sel_q;

  // The candidate is one bin and every other position two, so the floor of
  // the others is doubled.
  assign reduced     = signed'(DiffW'(power_sel_q)) - signed'({1'b0, floor_sel_q});
  assign reduced_abs = reduced[DiffW-1] ? DiffW'(-reduced) : DiffW'(reduced);
  assign scaled      = reduced >>> shift_q;

  always_comb begin
    max_bits = '0;
    for (int i = 0; i < DiffW; i++) begin
      if (max_q[i]) begin
        max_bits = 6'(i + 1);
      end
    end
  end

  // ===========================================================================
  // Products
  // ===========================================================================

  logic [2*AmpW-1:0] line_product;
  logic [2*AmpW-1:0] square_product;

  assign line_product   = amp_q * {1'b0, line_q[tone_q]};
  assign square_product = amp_q * amp_q;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  // score of the hypothesis, the floor value when the fit has no positive part
  logic signed [LogW-1:0] score;

  assign score = ((dot_q <= 0) || (norm_q == '0)) ? -LogW'(1 << (LogW - 1)) :
      LogW'((log_dot_q <<< 1) - log_norm_q);

  logic last_hyp;
  logic last_pos;

  assign last_hyp = (kind_q == HypPair) && (tone_a_q == ToneIdxW'(NumTone - 2))
                  && (tone_b_q == ToneIdxW'(NumTone - 1)) && (sign_q == 2'd3);
  assign last_pos = pos_q == PosIdxW'(NumPos - 1);

  // the select runs one step past the last position to drain its register
  logic               sel_end;
  logic [PosIdxW-1:0] sel_pos;

  assign sel_end = pos_q == PosIdxW'(NumPos);
  assign sel_pos = sel_end ? '0 : pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= PmIdle;
      kind_q         <= HypCarrier;
      tone_a_q       <= '0;
      tone_b_q       <= '0;
      sign_q         <= '0;
      pos_q          <= '0;
      tone_q         <= '0;
      bessel_count_q <= '0;
      kept_q         <= '0;
      shift_q        <= '0;
      max_q          <= '0;
      sel_valid_q    <= 1'b0;
      best_q         <= '0;
      best_offset_q  <= '0;
      first_hyp_q    <= 1'b0;
      done_q         <= 1'b0;
      short_q        <= 1'b0;
      amp_q          <= '0;
      energy_q       <= '0;
      dot_q          <= '0;
      norm_q         <= '0;
      log_dot_q      <= '0;
      log_norm_q     <= '0;
      hyp_abs_q      <= '0;
      hyp_neg_q      <= '0;
      hyp_offset_q   <= '0;
      pos_vec_q      <= '0;
      q_sel_q        <= '0;
      line_q         <= '0;
      qe_q           <= '0;
      ee_q           <= '0;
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
            state_q     <= PmFloor;
            pos_q       <= '0;
            max_q       <= '0;
            kept_q      <= '0;
            sel_valid_q <= 1'b0;
          end
        end

        // largest floor-reduced power, one position behind the select
        PmFloor, PmScale: begin
          sel_valid_q <= !sel_end && power_valid_i[sel_pos];
          if (sel_valid_q && (state_q == PmFloor)) begin
            kept_q <= kept_q + 1'b1;
            if (reduced_abs > max_q) begin
              max_q <= reduced_abs;
            end
          end
          if (!sel_end) begin
            pos_q <= pos_q + 1'b1;
          end else if (state_q == PmFloor) begin
            state_q <= PmShift;
          end else begin
            state_q <= PmHyp;
          end
        end

        PmShift: begin
          shift_q     <= (max_bits > 6'd15) ? 5'(max_bits - 6'd15) : '0;
          pos_q       <= '0;
          sel_valid_q <= 1'b0;
          state_q     <= PmScale;
          short_q     <= kept_q < (PosIdxW + 1)'(MinKept);
          if (!(|tone_valid_i) || (kept_q < (PosIdxW + 1)'(MinKept))) begin
            state_q <= PmDone;
          end
          kind_q        <= HypCarrier;
          tone_a_q      <= '0;
          tone_b_q      <= '0;
          sign_q        <= '0;
          first_hyp_q   <= 1'b1;
          best_offset_q <= '0;
        end

        PmHyp: begin
          hyp_abs_q    <= hyp_abs;
          hyp_neg_q    <= hyp_neg;
          hyp_offset_q <= hyp_offset;
          pos_q        <= '0;
          dot_q        <= '0;
          norm_q       <= '0;
          state_q      <= hyp_valid ? PmPos : PmNext;
        end

        PmPos: begin
          pos_vec_q <= pos_vec;
          q_sel_q   <= signed'(q_q[pos_q]);
          if (power_valid_i[pos_q]) begin
            state_q <= PmSelect;
          end else if (last_pos) begin
            state_q <= PmLog;
          end else begin
            pos_q <= pos_q + 1'b1;
          end
        end

        PmSelect: begin
          line_q  <= line_value;
          amp_q   <= AmpOne;
          tone_q  <= '0;
          state_q <= PmTone;
        end

        // one tone per cycle, disabled tones leave the amplitude as it is
        PmTone: begin
          if (tone_valid_i[tone_q]) begin
            amp_q <= AmpW'((line_product + 32'd16384) >> 15);
          end
          tone_q <= tone_q + 1'b1;
          if (tone_q == ToneIdxW'(NumTone - 1)) begin
            state_q <= PmSquare;
          end
        end

        PmSquare: begin
          energy_q <= AmpW'((square_product + 32'd16384) >> 15);
          state_q  <= PmMac;
        end

        PmMac: begin
          qe_q    <= q_sel_q * signed'({1'b0, energy_q});
          ee_q    <= energy_q * energy_q;
          state_q <= PmAdd;
        end

        PmAdd: begin
          dot_q  <= dot_q + SumW'(qe_q);
          norm_q <= norm_q + SumW'(ee_q);
          if (last_pos) begin
            state_q <= PmLog;
          end else begin
            pos_q   <= pos_q + 1'b1;
            state_q <= PmPos;
          end
        end

        PmLog: begin
          log_dot_q  <= log2_q6(SumW'(dot_q));
          log_norm_q <= log2_q6(norm_q);
          state_q    <= PmScore;
        end

        PmScore: begin
          first_hyp_q <= 1'b0;
          if (first_hyp_q || (score > best_q)) begin
            best_q        <= score;
            best_offset_q <= hyp_offset_q;
          end
          state_q <= PmNext;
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

  // selected power, one cycle ahead of its use
  always_ff @(posedge clk_i) begin
    power_sel_q <= power_i[sel_pos];
    floor_sel_q <= (sel_pos == '0) ? (DiffW - 1)'(floor_i) : (DiffW - 1)'({floor_i, 1'b0});
  end

  // scaled powers, written one position behind the select
  always_ff @(posedge clk_i) begin
    if ((state_q == PmScale) && sel_valid_q) begin
      q_q[pos_q-1'b1] <= AmpW'(scaled);
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == PmBessel) && (bessel_count_q != '0)) begin
      bessel_q[bessel_count_q-1'b1] <= bessel_value;
    end
  end

  assign done_o   = done_q;
  assign offset_o = best_offset_q;
  assign short_o  = short_q;
  assign bessel_o = bessel_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(StartWhenIdle_A, start_i, state_q == PmIdle)
  `TG_ASSERT_IMPL(ScaledFits_A, (state_q == PmScale) && sel_valid_q,
                  (scaled <= DiffW'(32767)) && (scaled >= -DiffW'(32768)))
  `TG_ASSERT_IMPL(PairOrder_A, start_i && pair_valid_i, pair_low_i < pair_high_i)
  `TG_ASSERT_KNOWN(StateKnown_A, state_q)
  `TG_ASSERT_INIT(PosRange_A, NumPos < (1 << PosIdxW))

endmodule
