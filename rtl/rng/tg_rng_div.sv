// -----------------------------------------------------------------------------
// tg_rng_div.sv : pipelined divider for tone amplitude
// -----------------------------------------------------------------------------

module tg_rng_div #(
    parameter int unsigned NumW  = 43,
    parameter int unsigned DenW  = 24,
    parameter int unsigned QuotW = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            valid_i,
    input logic [NumW-1:0] num_i,
    input logic [DenW-1:0] den_i,

    output logic             valid_o,
    output logic [QuotW-1:0] quot_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned RemW = DenW + QuotW;

  // ===========================================================================
  // Range check
  // ===========================================================================

  logic [QuotW:0]            valid_q;
  logic [QuotW:0][ RemW-1:0] rem_q;
  logic [QuotW:0][ DenW-1:0] den_q;
  logic [QuotW:0][QuotW-1:0] quot_q;
  logic [QuotW:0]            over_q;
  logic [QuotW:0]            zero_q;
  logic                      over;

  // quotient of QuotW bits exists only when num < den * 2^QuotW
  assign over = (NumW'(den_i) << QuotW) <= num_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[QuotW-1:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    rem_q[0]  <= over ? '0 : RemW'(num_i);
    den_q[0]  <= den_i;
    quot_q[0] <= '0;
    over_q[0] <= over;
    zero_q[0] <= (den_i == '0);
  end

  // ===========================================================================
  // Restoring stages, one quotient bit each
  // ===========================================================================

  for (genvar s = 1; s <= QuotW; s++) begin : g_stage
    localparam int unsigned Bit = QuotW - s;

    logic [RemW-1:0] trial;
    logic            fits;

    assign trial = RemW'(den_q[s-1]) << Bit;
    assign fits  = trial <= rem_q[s-1];

    always_ff @(posedge clk_i) begin
      rem_q[s]       <= fits ? rem_q[s-1] - trial : rem_q[s-1];
      den_q[s]       <= den_q[s-1];
      quot_q[s]      <= quot_q[s-1];
      quot_q[s][Bit] <= fits;
      over_q[s]      <= over_q[s-1];
      zero_q[s]      <= zero_q[s-1];
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  logic unused_last;

  assign unused_last = ^{rem_q[QuotW], den_q[QuotW]};
  assign valid_o     = valid_q[QuotW];
  assign quot_o      = zero_q[QuotW] ? '0 : (over_q[QuotW] ? '1 : quot_q[QuotW]);

  `TG_ASSERT_KNOWN(a_valid_known, valid_o)

endmodule
