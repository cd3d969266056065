// -----------------------------------------------------------------------------
// tg_acq_template.sv : triangle template passes over the periodogram
// -----------------------------------------------------------------------------

module tg_acq_template
  import tg_pkg::*;
#(
    parameter int unsigned PosW      = 14,
    parameter int unsigned PgmW      = 32,
    parameter int unsigned TemplateW = 11,
    parameter int unsigned FractionW = 13
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 start_i,
    input logic [TemplateW-1:0] width_i,
    input logic [          3:0] width_log_i,

    // sequencer states
    input logic clear_i,
    input logic second_start_i,
    input logic pass1_i,
    input logic pass2_i,

    input logic signed [PosW-1:0] nominal_i,
    input logic        [PosW-1:0] window_i,
    input logic signed [PosW-1:0] candidate_i,

    // read issue and its tag
    output logic                issue_o,
    output logic [FftLog2N-1:0] addr_o,
    output logic                fresh_o,
    output logic                empty_o,
    output logic                judge_o,
    output logic [FftLog2N-1:0] bin_o,
    output logic                allowed_o,

    // returning word and its tag
    input logic                ret_valid_i,
    input logic                ret_fresh_i,
    input logic                ret_empty_i,
    input logic                ret_judge_i,
    input logic                ret_allowed_i,
    input logic [FftLog2N-1:0] ret_bin_i,
    input logic [    PgmW-1:0] rdata_i,

    output logic                        eval_o,
    output logic                        found_o,
    output logic        [ FftLog2N-1:0] best_bin_o,
    output logic        [     PgmW-1:0] best_o,
    output logic        [     PgmW-1:0] second_o,
    output logic signed [FractionW-1:0] fraction_o
);

  `include "tg_assert.svh"

  localparam int unsigned UsableBins = 1792;
  localparam int unsigned SpanW = TemplateW - 1;
  localparam int unsigned IndexW = FftLog2N + 1;
  localparam int unsigned FirstW = PgmW + SpanW + 1;
  localparam int unsigned SumW = PgmW + 2 * (SpanW - 1);
  localparam int unsigned QuotW = 13;
  localparam int unsigned QuotSteps = QuotW - 1;

  typedef enum logic [1:0] {
    PhaseEnter,
    PhaseMiddle,
    PhaseLeave
  } phase_e;

  typedef enum logic [2:0] {
    FitIdle,
    FitDiff,
    FitSplit,
    FitDivide,
    FitScale,
    FitDone
  } fit_e;

  function automatic logic [PosW-1:0] abs_pos(logic signed [PosW-1:0] value);
    return value[PosW-1] ? PosW'(-value) : PosW'(value);
  endfunction

  // ===========================================================================
  // Shape: R = ceil(W/2), h = max(1, R/2), L = 2 bitlen(R-1)
  // ===========================================================================

  logic [SpanW-1:0] span_q;
  logic [SpanW-1:0] half_q;
  logic [      4:0] shift_q;
  logic [SpanW-1:0] span;

  assign span = SpanW'((width_i + 1'b1) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_q  <= SpanW'(1);
      half_q  <= SpanW'(1);
      shift_q <= '0;
    end else if (start_i) begin
      span_q  <= span;
      half_q  <= (span > SpanW'(1)) ? (span >> 1) : SpanW'(1);
      // 2 bitlen(W - 1) - 2 equals L for W = 2R - 1 and W = 2R
      shift_q <= (width_log_i > 4'd1) ? {width_log_i - 4'd1, 1'b0} : 5'd0;
    end
  end

  // ===========================================================================
  // Read stream: per step j the bins j, j-R and j-2R
  // ===========================================================================

  phase_e                     phase_q;
  logic        [  IndexW-1:0] index_q;
  logic        [  IndexW-1:0] index_last;
  logic        [  IndexW-1:0] lag1;
  logic        [  IndexW-1:0] lag2;
  logic        [FftLog2N-1:0] centre_bin;
  logic signed [    PosW-1:0] centre_off;
  logic                       passing;
  logic                       complete;

  assign passing    = pass1_i || pass2_i;
  assign index_last = IndexW'(FftN - 3) + IndexW'({span_q, 1'b0});
  assign lag1       = IndexW'(span_q);
  assign lag2       = IndexW'({span_q, 1'b0});
  assign issue_o    = passing && (index_q <= index_last);
  assign centre_bin = FftLog2N'(index_q - lag1 + 1'b1);
  assign centre_off = PosW'(signed'(centre_bin));
  assign complete   = (index_q + IndexW'(2)) >= lag2;

  always_comb begin
    unique case (phase_q)
      PhaseMiddle: addr_o = FftLog2N'(index_q - lag1);
      PhaseLeave:  addr_o = FftLog2N'(index_q - lag2);
      default:     addr_o = FftLog2N'(index_q);
    endcase
  end

  assign fresh_o = (phase_q == PhaseEnter);
  assign judge_o = (phase_q == PhaseLeave);
  assign empty_o = ((phase_q == PhaseMiddle) && (index_q < lag1))
                 || ((phase_q == PhaseLeave) && (index_q < lag2));
  assign bin_o = centre_bin;
  assign allowed_o = judge_o && complete && (abs_pos(
      centre_off
  ) <= PosW'(UsableBins)) && (abs_pos(
      PosW'(centre_off - nominal_i)
  ) <= window_i) && (pass1_i || (abs_pos(
      PosW'(centre_off - candidate_i)
  ) >= PosW'(lag2)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      phase_q <= PhaseEnter;
    end else if (clear_i || second_start_i) begin
      index_q <= '0;
      phase_q <= PhaseEnter;
    end else if (issue_o) begin
      unique case (phase_q)
        PhaseEnter:  phase_q <= PhaseMiddle;
        PhaseMiddle: phase_q <= PhaseLeave;
        default: begin
          phase_q <= PhaseEnter;
          index_q <= index_q + 1'b1;
        end
      endcase
    end
  end

  // ===========================================================================
  // Cascaded moving sums
  // ===========================================================================

  // The lagging first sum is formed again from the middle and leaving reads
  // rather than delayed, so the cascade needs no history memory.
  logic        [    PgmW-1:0] word;
  logic        [  FirstW-1:0] lead_q;
  logic        [  FirstW-1:0] lag_q;
  logic signed [  FirstW-1:0] slope_q;
  logic        [    SumW-1:0] sum_q;
  logic                       leave_valid_q;
  logic                       slope_valid_q;
  logic                       sum_valid_q;
  logic                       leave_allowed_q;
  logic                       slope_allowed_q;
  logic                       sum_allowed_q;
  logic        [FftLog2N-1:0] leave_bin_q;
  logic        [FftLog2N-1:0] slope_bin_q;
  logic        [FftLog2N-1:0] sum_bin_q;
  logic        [         2:0] inflight_q;

  assign word = ret_empty_i ? '0 : rdata_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leave_valid_q <= 1'b0;
      slope_valid_q <= 1'b0;
      sum_valid_q   <= 1'b0;
      inflight_q    <= '0;
    end else begin
      leave_valid_q <= passing && ret_valid_i && ret_judge_i;
      slope_valid_q <= leave_valid_q;
      sum_valid_q   <= slope_valid_q;
      inflight_q    <= inflight_q + 3'(issue_o) - 3'(passing && ret_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i || second_start_i) begin
      lead_q <= '0;
      lag_q  <= '0;
      sum_q  <= '0;
    end else begin
      if (passing && ret_valid_i) begin
        if (ret_fresh_i) begin
          lead_q <= lead_q + FirstW'(word);
        end else if (ret_judge_i) begin
          lag_q <= lag_q - FirstW'(word);
        end else begin
          lead_q <= lead_q - FirstW'(word);
          lag_q  <= lag_q + FirstW'(word);
        end
      end
      if (slope_valid_q) begin
        sum_q <= sum_q + SumW'(slope_q);
      end
    end

    // taken before the next entering word changes the lead sum
    if (leave_valid_q) begin
      slope_q <= signed'(lead_q - lag_q);
    end

    if (passing && ret_valid_i && ret_judge_i) begin
      leave_allowed_q <= ret_allowed_i;
      leave_bin_q     <= ret_bin_i;
    end
    slope_allowed_q <= leave_allowed_q;
    slope_bin_q     <= leave_bin_q;
    sum_allowed_q   <= slope_allowed_q;
    sum_bin_q       <= slope_bin_q;
  end

  // ===========================================================================
  // Best and second window, neighbours at +-h
  // ===========================================================================

  logic [    SumW-1:0] best_q;
  logic [    SumW-1:0] second_q;
  logic [    SumW-1:0] upper_q;
  logic [    SumW-1:0] lower_q;
  logic [FftLog2N-1:0] best_bin_q;
  logic [FftLog2N-1:0] upper_bin_q;
  logic [FftLog2N-1:0] lower_bin_q;

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      best_q     <= '0;
      best_bin_q <= '0;
    end else if (sum_valid_q && pass1_i && sum_allowed_q && (sum_q > best_q)) begin
      best_q     <= sum_q;
      best_bin_q <= sum_bin_q;
    end

    if (second_start_i) begin
      second_q    <= '0;
      upper_q     <= '0;
      lower_q     <= '0;
      upper_bin_q <= best_bin_q + FftLog2N'(half_q);
      lower_bin_q <= best_bin_q - FftLog2N'(half_q);
    end else if (sum_valid_q && pass2_i) begin
      if (sum_allowed_q && (sum_q > second_q)) begin
        second_q <= sum_q;
      end

      // the complete window of a centre is the last one streamed
      if (sum_bin_q == upper_bin_q) begin
        upper_q <= sum_q;
      end
      if (sum_bin_q == lower_bin_q) begin
        lower_q <= sum_q;
      end
    end
  end

  // ===========================================================================
  // Interpolated peak: 8h (b - a) / (a + b) sixteenths of a bin
  // ===========================================================================

  logic                          drained;
  fit_e                          fit_q;
  logic        [       SumW-1:0] above_q;
  logic        [       SumW-1:0] below_q;
  logic        [         SumW:0] total_q;
  logic        [         SumW:0] rest_q;
  logic                          rising_q;
  logic        [      QuotW-1:0] quot_q;
  logic        [            3:0] count_q;
  logic        [       SumW+1:0] trial;
  logic        [QuotW+SpanW-1:0] scaled;
  logic signed [  FractionW-1:0] fraction_q;

  assign drained = pass2_i && !issue_o && (inflight_q == '0) && !leave_valid_q && !slope_valid_q
                 && !sum_valid_q;
  assign trial = {rest_q, 1'b0} - {1'b0, total_q};
  assign scaled = (QuotW + SpanW)'(quot_q) * (QuotW + SpanW)'(half_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_q <= FitIdle;
    end else if (clear_i || second_start_i) begin
      fit_q <= FitIdle;
    end else begin
      unique case (fit_q)
        FitIdle:   fit_q <= drained ? FitDiff : FitIdle;
        FitDiff:   fit_q <= FitSplit;
        FitSplit:  fit_q <= FitDivide;
        FitDivide: fit_q <= (count_q == 4'(QuotSteps)) ? FitScale : FitDivide;
        FitScale:  fit_q <= FitDone;
        default:   fit_q <= FitDone;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      fraction_q <= '0;
    end

    unique case (fit_q)
      FitDiff: begin
        above_q <= (best_q > upper_q) ? best_q - upper_q : '0;
        below_q <= (best_q > lower_q) ? best_q - lower_q : '0;
      end

      // quotient bit 12 first, as u <= a + b
      FitSplit: begin
        rising_q <= below_q >= above_q;
        total_q  <= {1'b0, above_q} + {1'b0, below_q};
        rest_q   <= (below_q >= above_q) ? {1'b0, below_q - above_q} : {1'b0, above_q - below_q};
        count_q  <= '0;
      end

      FitDivide: begin
        if (count_q == '0) begin
          quot_q[QuotW-1] <= (rest_q >= total_q) && (total_q != '0);
          if ((rest_q >= total_q) && (total_q != '0)) begin
            rest_q <= rest_q - total_q;
          end
        end else begin
          quot_q[4'(QuotW-1)-count_q] <= !trial[SumW+1] && (total_q != '0);
          rest_q <= trial[SumW+1] ? {rest_q[SumW-1:0], 1'b0} : trial[SumW:0];
        end
        count_q <= count_q + 1'b1;
      end

      FitScale: begin
        fraction_q <= rising_q ? FractionW'(scaled >> 9) : -FractionW'(scaled >> 9);
      end

      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign eval_o = leave_valid_q || slope_valid_q || sum_valid_q || (pass2_i && (fit_q != FitDone));
  assign found_o = best_q != '0;
  assign best_bin_o = best_bin_q;
  assign best_o = PgmW'(best_q >> shift_q);
  assign second_o = PgmW'(second_q >> shift_q);
  assign fraction_o = fraction_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  phase_e ret_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_phase_q <= PhaseEnter;
    end else if (clear_i || second_start_i) begin
      ret_phase_q <= PhaseEnter;
    end else if (passing && ret_valid_i) begin
      ret_phase_q <= (ret_phase_q == PhaseLeave) ? PhaseEnter : phase_e'(ret_phase_q + 1'b1);
    end
  end

  `TG_ASSERT_IMPL(OnePass_A, pass1_i, !pass2_i)
  `TG_ASSERT_IMPL(
      ReturnOrder_A, passing && ret_valid_i,
      (ret_fresh_i == (ret_phase_q == PhaseEnter)) && (ret_judge_i == (ret_phase_q == PhaseLeave)))
  `TG_ASSERT_IMPL(FitAfterPass_A, fit_q == FitDivide, !issue_o && !ret_valid_i)
  `TG_ASSERT_IMPL(FirstSumsInRange_A, leave_valid_q, !lead_q[FirstW-1] && !lag_q[FirstW-1])
  `TG_ASSERT(InflightBound_A, inflight_q <= 3'(RamReadLat + 1))
  `TG_ASSERT_KNOWN(IssueKnown_A, issue_o)

endmodule
