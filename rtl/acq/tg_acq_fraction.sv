// -----------------------------------------------------------------------------
// tg_acq_fraction.sv : sub-bin offset of a peak from its neighbours
// -----------------------------------------------------------------------------

module tg_acq_fraction #(
    parameter int unsigned PgmW = 32
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic        [PgmW-1:0] peak_i,
    input  logic        [PgmW-1:0] lower_i,
    input  logic        [PgmW-1:0] upper_i,
    output logic                   done_o,
    output logic signed [     4:0] fraction_o,
    output logic        [PgmW-1:0] near_o
);

  `include "tg_assert.svh"

  localparam int unsigned QuotW = 6;
  localparam int unsigned NumW = PgmW + QuotW;

  // ===========================================================================
  // Ratio 32 P_near / P_peak, one quotient bit per cycle
  // ===========================================================================

  logic             busy_q;
  logic             done_q;
  logic [      2:0] bit_q;
  logic [ NumW-1:0] num_q;
  logic [QuotW-1:0] quot_q;
  logic             up_q;
  logic [ PgmW-1:0] near_q;
  logic             up;
  logic [ PgmW-1:0] near;
  logic [ NumW-1:0] trial;

  // the larger neighbour, the upper one on a tie
  assign up    = upper_i >= lower_i;
  assign near  = up ? upper_i : lower_i;

  assign trial = NumW'(peak_i) << bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      bit_q  <= '0;
      num_q  <= '0;
      quot_q <= '0;
      up_q   <= 1'b0;
      near_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q <= 1'b1;
        bit_q  <= 3'(QuotW - 1);
        up_q   <= up;
        near_q <= near;
        num_q  <= NumW'({near, 5'd0});
        quot_q <= '0;
      end else if (busy_q) begin
        if (num_q >= trial) begin
          num_q  <= num_q - trial;
          quot_q <= quot_q | (QuotW'(1) << bit_q);
        end
        bit_q <= bit_q - 1'b1;
        if (bit_q == '0) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Offset table
  // ===========================================================================

  // round(16 sqrt(r) / (1 + sqrt(r))) for r = q / 32, exact for a pure tone
  // whose two largest bins have the magnitude ratio d / (1 - d)
  function automatic logic [3:0] offset_table(logic [QuotW-1:0] quot);
    if (quot == 6'd0) begin
      return 4'd0;
    end else if (quot == 6'd1) begin
      return 4'd2;
    end else if (quot == 6'd2) begin
      return 4'd3;
    end else if (quot <= 6'd4) begin
      return 4'd4;
    end else if (quot <= 6'd8) begin
      return 4'd5;
    end else if (quot <= 6'd14) begin
      return 4'd6;
    end else if (quot <= 6'd24) begin
      return 4'd7;
    end
    return 4'd8;
  endfunction

  assign done_o     = done_q;
  assign near_o     = near_q;
  assign fraction_o = up_q ? 5'(offset_table(quot_q)) : -5'(offset_table(quot_q));

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(StartWhenIdle_A, start_i, !busy_q)
  `TG_ASSERT_IMPL(PeakNonZero_A, start_i, peak_i != '0)
  `TG_ASSERT_IMPL(RatioInRange_A, done_q, quot_q <= QuotW'(32))

endmodule
