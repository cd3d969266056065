// -----------------------------------------------------------------------------
// tg_rng_div.sv : serial divider for tone amplitude
// -----------------------------------------------------------------------------

module tg_rng_div #(
    parameter int unsigned NumW  = 43,
    parameter int unsigned DenW  = 24,
    parameter int unsigned QuotW = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            start_i,
    input logic [NumW-1:0] num_i,
    input logic [DenW-1:0] den_i,

    output logic             busy_o,
    output logic             done_o,
    output logic [QuotW-1:0] quot_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned RemW = DenW + QuotW;
  localparam int unsigned CountW = $clog2(QuotW + 1);

  // ===========================================================================
  // Control
  // ===========================================================================

  logic              busy_q;
  logic [CountW-1:0] count_q;
  logic              last;

  assign last = busy_q && (count_q == CountW'(QuotW));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      count_q <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      count_q <= '0;
    end else if (last) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      count_q <= count_q + CountW'(1);
    end
  end

  // ===========================================================================
  // Restoring steps, one quotient bit a cycle
  // ===========================================================================

  // quotient of QuotW bits exists only when num < den * 2^QuotW
  logic             over;
  logic [ RemW-1:0] rem_q;
  logic [ RemW-1:0] trial_q;
  logic [QuotW-1:0] quot_q;
  logic             over_q;
  logic             zero_q;
  logic             fits;

  assign over = (NumW'(den_i) << QuotW) <= num_i;
  assign fits = trial_q <= rem_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rem_q   <= over ? '0 : RemW'(num_i);
      trial_q <= RemW'(den_i) << (QuotW - 1);
      quot_q  <= '0;
      over_q  <= over;
      zero_q  <= (den_i == '0);
    end else if (busy_q && !last) begin
      rem_q   <= fits ? rem_q - trial_q : rem_q;
      trial_q <= trial_q >> 1;
      quot_q  <= {quot_q[QuotW-2:0], fits};
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  assign busy_o = busy_q;
  assign done_o = last;
  assign quot_o = zero_q ? '0 : (over_q ? '1 : quot_q);

  `TG_ASSERT_IMPL(a_start_when_free, start_i, !busy_q || last)
  `TG_ASSERT_IMPL(a_quot_known, done_o, !$isunknown(quot_o))

endmodule
