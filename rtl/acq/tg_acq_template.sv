// -----------------------------------------------------------------------------
// tg_acq_template.sv : main-lobe template sums over the periodogram
// -----------------------------------------------------------------------------

module tg_acq_template
  import tg_pkg::*;
#(
    parameter int unsigned PosW      = 14,
    parameter int unsigned PgmW      = 32,
    parameter int unsigned TemplateW = 11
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

    output logic                eval_o,
    output logic                found_o,
    output logic [FftLog2N-1:0] best_bin_o,
    output logic [    PgmW-1:0] best_o,
    output logic [    PgmW-1:0] second_o
);

  `include "tg_assert.svh"

  localparam int unsigned UsableBins = 1792;
  localparam int unsigned TsumW = PgmW + TemplateW + 1;
  localparam int unsigned TstepW = FftLog2N + 2;

  function automatic logic [PosW-1:0] abs_pos(logic signed [PosW-1:0] value);
    return value[PosW-1] ? PosW'(-value) : PosW'(value);
  endfunction

  // ===========================================================================
  // Window position, two reads per window: the new bin and the one leaving
  // ===========================================================================

  logic        [TemplateW-1:0] width_q;
  logic        [          3:0] width_log_q;
  logic        [   TstepW-1:0] step_q;
  logic                        phase_q;
  logic        [ FftLog2N-1:0] centre_bin;
  logic signed [     PosW-1:0] centre_off;
  logic                        passing;
  logic                        eval_q;

  assign passing = pass1_i || pass2_i;
  assign issue_o = passing && (step_q <= TstepW'(FftN - 2) + TstepW'(width_q));
  assign centre_bin = FftLog2N'(step_q - TstepW'(width_q >> 1));
  assign centre_off = PosW'(signed'(centre_bin));
  assign addr_o = phase_q ? FftLog2N'(step_q - TstepW'(width_q)) : FftLog2N'(step_q);
  assign fresh_o = !phase_q;
  assign empty_o = phase_q && (step_q < TstepW'(width_q));
  assign judge_o = phase_q && (step_q >= TstepW'(width_q) - 1'b1);
  assign bin_o = centre_bin;
  assign allowed_o = (abs_pos(
      centre_off
  ) <= PosW'(UsableBins)) && (abs_pos(
      PosW'(centre_off - nominal_i)
  ) <= window_i) && (pass1_i || (abs_pos(
      PosW'(centre_off - candidate_i)
  ) >= PosW'(width_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q     <= '0;
      width_log_q <= '0;
      step_q      <= '0;
      phase_q     <= 1'b0;
      eval_q      <= 1'b0;
    end else begin
      eval_q <= ret_valid_i && !ret_fresh_i && ret_judge_i && passing;
      if (start_i) begin
        width_q     <= width_i;
        width_log_q <= width_log_i;
      end
      if (clear_i || second_start_i) begin
        step_q  <= '0;
        phase_q <= 1'b0;
      end else if (issue_o) begin
        phase_q <= !phase_q;
        if (phase_q) begin
          step_q <= step_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Running sum, best and second window
  // ===========================================================================

  logic [   TsumW-1:0] sum_q;
  logic [   TsumW-1:0] best_q;
  logic [   TsumW-1:0] second_q;
  logic [FftLog2N-1:0] best_bin_q;
  logic                allowed_q;
  logic [FftLog2N-1:0] bin_q;

  always_ff @(posedge clk_i) begin
    if (clear_i || second_start_i) begin
      sum_q <= '0;
    end else if (ret_valid_i && passing) begin
      if (ret_fresh_i) begin
        sum_q <= sum_q + TsumW'(rdata_i);
      end else if (!ret_empty_i) begin
        sum_q <= sum_q - TsumW'(rdata_i);
      end
      if (!ret_fresh_i) begin
        allowed_q <= ret_allowed_i;
        bin_q     <= ret_bin_i;
      end
    end
    if (clear_i) begin
      best_q     <= '0;
      best_bin_q <= '0;
    end else if (eval_q && pass1_i && allowed_q && (sum_q > best_q)) begin
      best_q     <= sum_q;
      best_bin_q <= bin_q;
    end
    if (second_start_i) begin
      second_q <= '0;
    end else if (eval_q && pass2_i && allowed_q && (sum_q > second_q)) begin
      second_q <= sum_q;
    end
  end

  assign eval_o     = eval_q;
  assign found_o    = best_q != '0;
  assign best_bin_o = best_bin_q;
  assign best_o     = PgmW'(best_q >> width_log_q);
  assign second_o   = PgmW'(second_q >> width_log_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(OnePass_A, pass1_i, !pass2_i)
  `TG_ASSERT_KNOWN(IssueKnown_A, issue_o)

endmodule
