// -----------------------------------------------------------------------------
// tg_acq_returns.sv : returned periodogram words and the ratio test
// -----------------------------------------------------------------------------

module tg_acq_returns
  import tg_pkg::*;
#(
    parameter int unsigned PgmW   = 32,
    parameter int unsigned NumPos = 4 * NumTone + 5
) (
    input logic clk_i,
    input logic rst_ni,

    // tag and word of the returning read
    input logic                valid_i,
    input logic [FftLog2N-1:0] bin_i,
    input logic                allowed_i,
    input logic                judge_i,
    input logic                first_of_three_i,
    input logic                last_of_three_i,
    input logic                beside_i,
    input logic                side_i,
    input logic [         4:0] slot_i,
    input logic [    PgmW-1:0] rdata_i,

    // sequencer
    input logic            choose_i,
    input logic            pm_read_i,
    input logic            pass1_i,
    input logic            pass1_first_i,
    input logic            pass2_i,
    input logic            pass2_first_i,
    input logic            template_second_i,
    input logic [PgmW-1:0] template_second_power_i,

    // peak to second peak
    input  logic            ratio_i,
    input  logic [PgmW-1:0] peak_i,
    input  logic            peak_near_i,
    input  logic [PgmW-1:0] near_max_i,
    input  logic [    15:0] ratio_thr_i,
    output logic            ratio_last_o,
    output logic            ratio_above_o,

    output logic                          local_max_o,
    output logic [    PgmW-1:0]           centre_o,
    output logic [FftLog2N-1:0]           centre_bin_o,
    output logic [    PgmW-1:0]           line_max_o,
    output logic [    PgmW-1:0]           near_lo_o,
    output logic [    PgmW-1:0]           near_hi_o,
    output logic [  NumPos-1:1][PgmW-1:0] pm_power_o,
    output logic [  NumPos-1:1]           pm_valid_o,
    output logic [    PgmW-1:0]           floor_o
);

  `include "tg_assert.svh"

  logic [         PgmW-1:0]           left_q;
  logic [         PgmW-1:0]           centre_q;
  logic                               centre_allowed_q;
  logic [     FftLog2N-1:0]           centre_bin_q;
  logic [         PgmW-1:0]           run_max_q;
  logic [         PgmW-1:0]           second_q;
  logic [         PgmW-1:0]           near_lo_q;
  logic [         PgmW-1:0]           near_hi_q;
  logic [       NumPos-1:1][PgmW-1:0] pm_power_q;
  logic [       NumPos-1:1]           pm_valid_q;
  logic [FftLog2N+PgmW-1:0]           total_q;
  logic [              2:0]           ratio_step_q;
  logic [             31:0]           ratio_low_q;
  logic [             31:0]           ratio_high_q;
  logic [           PgmW:0]           ratio_peak_q;
  logic [             47:0]           ratio_lhs_q;
  logic [             47:0]           ratio_rhs_q;
  logic [         PgmW-1:0]           line_max;
  logic                               line_end;

  assign line_max = (rdata_i > run_max_q) ? rdata_i : run_max_q;
  assign line_end = valid_i && last_of_three_i && pm_read_i;

  // pattern positions, the middle bin and the larger of its neighbours
  logic [PgmW-1:0] line_low_q;
  logic [PgmW-1:0] line_mid_q;
  logic [PgmW-1:0] pair_mid_q;
  logic [PgmW-1:0] pair_side_q;
  logic [     4:0] pair_slot_q;
  logic            pair_write_q;
  logic [  PgmW:0] pair_sum;
  logic [PgmW-1:0] pair_power;

  assign pair_sum   = {1'b0, pair_mid_q} + {1'b0, pair_side_q};
  assign pair_power = pair_sum[PgmW] ? '1 : pair_sum[PgmW-1:0];

  // ===========================================================================
  // Line maxima and pattern slots
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_max_q    <= '0;
      pm_valid_q   <= '0;
      pair_write_q <= 1'b0;
      pair_slot_q  <= '0;
    end else begin
      if (valid_i && first_of_three_i) begin
        run_max_q <= rdata_i;
      end else if (valid_i && (rdata_i > run_max_q)) begin
        run_max_q <= rdata_i;
      end
      pair_write_q <= line_end;
      if (line_end) begin
        pair_slot_q <= slot_i;
      end
      if (choose_i) begin
        pm_valid_q <= '0;
      end else if (pair_write_q) begin
        pm_valid_q[pair_slot_q] <= 1'b1;
      end
    end
  end

  // The sum is registered a cycle after the last read, so the pattern
  // powers land one cycle later than the line maxima.
  always_ff @(posedge clk_i) begin
    if (valid_i && first_of_three_i) begin
      line_low_q <= rdata_i;
    end else if (valid_i && !last_of_three_i) begin
      line_mid_q <= rdata_i;
    end
    if (line_end) begin
      pair_mid_q  <= line_mid_q;
      pair_side_q <= (rdata_i > line_low_q) ? rdata_i : line_low_q;
    end
  end

  // ===========================================================================
  // Stream window, neighbours and second peak
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      left_q           <= centre_q;
      centre_q         <= rdata_i;
      centre_allowed_q <= allowed_i;
      centre_bin_q     <= bin_i;
    end

    if (pass2_i) begin
      if (pass2_first_i) begin
        second_q <= '0;
      end else if (valid_i && judge_i && centre_allowed_q && (centre_q > second_q)) begin
        second_q <= centre_q;
      end
    end
    if (template_second_i) begin
      second_q <= template_second_power_i;
    end

    // every bin once, for the floor of the pattern fit
    if (pass1_i) begin
      if (pass1_first_i) begin
        total_q <= '0;
      end else if (valid_i && judge_i) begin
        total_q <= total_q + (FftLog2N + PgmW)'(rdata_i);
      end
    end

    if (valid_i && beside_i) begin
      if (side_i) begin
        near_hi_q <= rdata_i;
      end else begin
        near_lo_q <= rdata_i;
      end
    end

    if (choose_i) begin
      pm_power_q <= '0;
    end
    if (pair_write_q) begin
      pm_power_q[pair_slot_q] <= pair_power;
    end
  end

  // ===========================================================================
  // Ratio test
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_step_q <= '0;
    end else if (ratio_i) begin
      ratio_step_q <= ratio_step_q + 1'b1;
    end else begin
      ratio_step_q <= '0;
    end
  end

  // The line search adds the larger neighbour of the peak, chosen by the
  // fraction, because the carrier spreads over two bins when it falls between
  // them or drifts during a look.
  // 256 P_peak against the threshold times P_second, in two halves
  always_ff @(posedge clk_i) begin
    if (ratio_i) begin
      unique case (ratio_step_q)
        3'd0: begin
          ratio_low_q  <= second_q[15:0] * ratio_thr_i;
          ratio_high_q <= second_q[31:16] * ratio_thr_i;
          ratio_peak_q <= {1'b0, peak_i} + (peak_near_i ? {1'b0, near_max_i} : '0);
        end
        3'd1: begin
          ratio_rhs_q <= {16'd0, ratio_low_q} + {ratio_high_q, 16'd0};
          ratio_lhs_q <= {7'd0, ratio_peak_q, 8'd0};
        end
        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign local_max_o  = valid_i && judge_i && centre_allowed_q && (centre_q > left_q)
                      && (centre_q >= rdata_i) && (centre_q != '0);
  assign centre_o = centre_q;
  assign centre_bin_o = centre_bin_q;
  assign line_max_o = line_max;
  assign near_lo_o = near_lo_q;
  assign near_hi_o = near_hi_q;
  assign pm_power_o = pm_power_q;
  assign pm_valid_o = pm_valid_q;
  assign floor_o = PgmW'(total_q >> FftLog2N);

  assign ratio_last_o = ratio_i && (ratio_step_q == 3'd3);
  assign ratio_above_o = ratio_lhs_q > ratio_rhs_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(SlotInRange_A, line_end, (slot_i != '0) && (slot_i <= 5'(NumPos - 1)))
  `TG_ASSERT_IMPL(PairAfterChoose_A, pair_write_q, !choose_i)
  `TG_ASSERT_IMPL(BesideAlone_A, valid_i && beside_i, !first_of_three_i && !last_of_three_i)
  `TG_ASSERT_KNOWN(PmValidKnown_A, pm_valid_q)

endmodule
