// -----------------------------------------------------------------------------
// tg_mul.sv : pipelined signed multiplier
// -----------------------------------------------------------------------------

module tg_mul #(
    parameter int AW     = 18,
    parameter int BW     = 18,
    parameter int Stages = 2
) (
    input  logic                    clk_i,
    input  logic signed [   AW-1:0] a_i,
    input  logic signed [   BW-1:0] b_i,
    output logic signed [AW+BW-1:0] p_o
);

  `include "tg_assert.svh"

  localparam int PW = AW + BW;

  // ===========================================================================
  // Operand registers
  // ===========================================================================

  logic signed [AW-1:0] a_q;
  logic signed [BW-1:0] b_q;

  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    b_q <= b_i;
  end

  // ===========================================================================
  // Product pipeline
  // ===========================================================================

  // stages beyond two delay the product
  logic signed [PW-1:0] prod_q[Stages-1];

  always_ff @(posedge clk_i) begin
    prod_q[0] <= a_q * b_q;
    for (int s = 1; s < Stages - 1; s++) begin
      prod_q[s] <= prod_q[s-1];
    end
  end

  assign p_o = prod_q[Stages-2];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_INIT(a_stages, Stages >= 2)

  `TG_ASSERT_IMPL(a_known, !$isunknown({$past(a_i, Stages), $past(b_i, Stages)}), !$isunknown(p_o),
                  clk_i, 1'b1)

endmodule
