// -----------------------------------------------------------------------------
// tg_chan_mul2.sv : signed product as two half products
// -----------------------------------------------------------------------------

module tg_chan_mul2 #(
    parameter  int AW  = 18,
    parameter  int BW  = 18,
    localparam int LoW = BW / 2,
    localparam int HiW = BW - LoW
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic signed [    AW-1:0] a_lo_i,
    input  logic signed [    AW-1:0] a_hi_i,
    input  logic signed [    BW-1:0] b_i,
    output logic signed [  AW+LoW:0] lo_o,
    output logic signed [AW+HiW-1:0] hi_o
);

  `include "tg_assert.svh"

  // The product is (hi_o << LoW) + lo_o. The low half of b is unsigned, so
  // it goes to its multiplier with a zero sign bit. a_lo_i and a_hi_i carry
  // the same value. Driven from two registers, they stop synthesis from
  // merging the operand registers of the two multipliers, whose merged
  // register would drive both arrays.
  logic signed [  LoW:0] b_lo;
  logic signed [HiW-1:0] b_hi;

  assign b_lo = {1'b0, b_i[LoW-1:0]};
  assign b_hi = b_i[BW-1:LoW];

  tg_mul #(
      .AW    (AW),
      .BW    (LoW + 1),
      .Stages(2)
  ) u_mul_lo (
      .clk_i(clk_i),
      .a_i  (a_lo_i),
      .b_i  (b_lo),
      .p_o  (lo_o)
  );

  tg_mul #(
      .AW    (AW),
      .BW    (HiW),
      .Stages(2)
  ) u_mul_hi (
      .clk_i(clk_i),
      .a_i  (a_hi_i),
      .b_i  (b_hi),
      .p_o  (hi_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  localparam int PW = AW + BW;

`ifndef SYNTHESIS

  // the product is checked once both pipeline stages hold inputs from after
  // reset
  logic [1:0] filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else begin
      filled_q <= {filled_q[0], 1'b1};
    end
  end

`endif

  `TG_ASSERT_INIT(a_widths, BW >= 4)
  `TG_ASSERT_IMPL(a_same_operand, filled_q[0], a_lo_i == a_hi_i)
  `TG_ASSERT_IMPL(a_product, filled_q[1], ((PW'(hi_o) <<< LoW) + PW'(lo_o)) == PW'($past(a_lo_i, 2)
                  * $past(b_i, 2)))

endmodule
