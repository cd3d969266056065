// -----------------------------------------------------------------------------
// tg_sup_fit_mul.sv : shared pattern-fit multiplier
// -----------------------------------------------------------------------------

module tg_sup_fit_mul #(
    parameter int unsigned MulW = 34
) (
    input logic clk_i,

    input  logic signed [  MulW-1:0] op_a_i,
    input  logic signed [  MulW-1:0] op_b_i,
    output logic signed [2*MulW-1:0] p_o
);

  `include "tg_assert.svh"

  // The product is formed from four half-width partial products and three
  // adds, one stage each, four cycles in all.
  localparam int unsigned HalfW = MulW / 2;

  logic signed [  HalfW-1:0] a_hi;
  logic signed [    HalfW:0] a_lo;
  logic signed [  HalfW-1:0] b_hi;
  logic signed [    HalfW:0] b_lo;
  logic signed [2*HalfW-1:0] pp_hh;
  logic signed [  2*HalfW:0] pp_hl;
  logic signed [  2*HalfW:0] pp_lh;
  // the low halves are below 2^17, so their product is below 2^34
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [2*HalfW+1:0] pp_ll;
  /* verilator lint_on UNUSEDSIGNAL */

  assign a_hi = op_a_i[MulW-1:HalfW];
  assign a_lo = {1'b0, op_a_i[HalfW-1:0]};
  assign b_hi = op_b_i[MulW-1:HalfW];
  assign b_lo = {1'b0, op_b_i[HalfW-1:0]};

  tg_mul #(
      .AW    (HalfW),
      .BW    (HalfW),
      .Stages(2)
  ) u_mul_hh (
      .clk_i(clk_i),
      .a_i  (a_hi),
      .b_i  (b_hi),
      .p_o  (pp_hh)
  );

  tg_mul #(
      .AW    (HalfW),
      .BW    (HalfW + 1),
      .Stages(2)
  ) u_mul_hl (
      .clk_i(clk_i),
      .a_i  (a_hi),
      .b_i  (b_lo),
      .p_o  (pp_hl)
  );

  tg_mul #(
      .AW    (HalfW + 1),
      .BW    (HalfW),
      .Stages(2)
  ) u_mul_lh (
      .clk_i(clk_i),
      .a_i  (a_lo),
      .b_i  (b_hi),
      .p_o  (pp_lh)
  );

  tg_mul #(
      .AW    (HalfW + 1),
      .BW    (HalfW + 1),
      .Stages(2)
  ) u_mul_ll (
      .clk_i(clk_i),
      .a_i  (a_lo),
      .b_i  (b_lo),
      .p_o  (pp_ll)
  );

  // cross terms, then the upper half of the low product, then the high product
  logic signed [2*HalfW+1:0] mid_q;
  logic signed [2*HalfW+2:0] cross_q;
  logic signed [2*HalfW-1:0] hh_q;
  logic signed [2*HalfW-1:0] hh2_q;
  logic        [2*HalfW-1:0] ll_q;
  logic        [  HalfW-1:0] ll_lo_q;
  logic        [  HalfW-1:0] ll_lo2_q;
  logic        [  HalfW-1:0] cross_lo_q;
  logic signed [2*HalfW-1:0] top_q;

  always_ff @(posedge clk_i) begin
    mid_q      <= (2 * HalfW + 2)'(pp_hl) + (2 * HalfW + 2)'(pp_lh);
    hh_q       <= pp_hh;
    ll_q       <= pp_ll[2*HalfW-1:0];

    cross_q    <= (2 * HalfW + 3)'(mid_q) + (2 * HalfW + 3)'({1'b0, ll_q[2*HalfW-1:HalfW]});
    hh2_q      <= hh_q;
    ll_lo_q    <= ll_q[HalfW-1:0];

    top_q      <= hh2_q + (2 * HalfW)'(cross_q >>> HalfW);
    cross_lo_q <= cross_q[HalfW-1:0];
    ll_lo2_q   <= ll_lo_q;
  end

  assign p_o = {top_q, cross_lo_q, ll_lo2_q};

  `TG_ASSERT_INIT(a_even_width, MulW % 2 == 0)

endmodule
