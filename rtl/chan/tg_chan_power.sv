// -----------------------------------------------------------------------------
// tg_chan_power.sv : acquisition power law x, x^2 or x^4
// -----------------------------------------------------------------------------

module tg_chan_power
  import tg_pkg::*;
#(
    parameter int unsigned TagW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    in_valid_i,
    input logic        [ChanW-1:0] in_chan_i,
    input logic        [ TagW-1:0] in_tag_i,
    input power_law_e              in_law_i,
    input logic signed [  CsW-1:0] in_re_i,
    input logic signed [  CsW-1:0] in_im_i,

    output logic                    out_valid_o,
    output logic        [ChanW-1:0] out_chan_o,
    output logic        [ TagW-1:0] out_tag_o,
    output logic signed [ AcqW-1:0] out_re_o,
    output logic signed [ AcqW-1:0] out_im_o
);

  `include "tg_assert.svh"

  localparam int unsigned Latency = 10;
  localparam int unsigned SqInW = CsW + 1;  // a + b and a - b
  localparam int unsigned SqW = 2 * SqInW;  // x^2 exact
  localparam int unsigned WW = 17;  // x^2 rescaled for x^4
  localparam int unsigned QuInW = WW + 1;
  localparam int unsigned QuW = 2 * QuInW;  // x^4 of w exact
  localparam int unsigned Sq2Shift = 12;
  localparam int unsigned WShift = 15;
  localparam int unsigned Qu4Shift = 8;
  localparam int unsigned X2Delay = 5;  // aligns x^2 with x^4

  // ===========================================================================
  // Saturating round
  // ===========================================================================

  function automatic logic signed [AcqW-1:0] sat_out(input logic signed [QuW:0] value);
    if (value > (QuW + 1)'((1 << (AcqW - 1)) - 1)) begin
      return AcqW'((1 << (AcqW - 1)) - 1);
    end else if (value < -(QuW + 1)'(1 << (AcqW - 1))) begin
      return AcqW'(-(1 << (AcqW - 1)));
    end else begin
      return value[AcqW-1:0];
    end
  endfunction

  function automatic logic signed [WW-1:0] sat_w(input logic signed [SqW:0] value);
    if (value > (SqW + 1)'((1 << (WW - 1)) - 1)) begin
      return WW'((1 << (WW - 1)) - 1);
    end else if (value < -(SqW + 1)'(1 << (WW - 1))) begin
      return WW'(-(1 << (WW - 1)));
    end else begin
      return value[WW-1:0];
    end
  endfunction

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  logic       [Latency-1:0] valid_q;
  logic       [  ChanW-1:0] chan_q  [Latency];
  logic       [   TagW-1:0] tag_q   [Latency];
  power_law_e               law_q   [Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      chan_q  <= '{default: '0};
      tag_q   <= '{default: '0};
      law_q   <= '{default: PowerX1};
    end else begin
      valid_q   <= {valid_q[Latency-2:0], in_valid_i};
      chan_q[0] <= in_chan_i;
      tag_q[0]  <= in_tag_i;
      law_q[0]  <= in_law_i;
      for (int i = 1; i < Latency; i++) begin
        chan_q[i] <= chan_q[i-1];
        tag_q[i]  <= tag_q[i-1];
        law_q[i]  <= law_q[i-1];
      end
    end
  end

  // ===========================================================================
  // Square of x
  // ===========================================================================

  // A sample arrives every fourth cycle, so one multiplier forms both
  // products of a square, the cross product in the sample's second cycle
  // and (a + b)(a - b) in its third. Each product comes as two half
  // products (tg_chan_mul2), which are added in the rounding stage together
  // with its rounding constant.
  localparam int unsigned SqLoW = SqInW / 2;
  localparam int unsigned QuLoW = QuInW / 2;

  logic signed [      CsW-1:0] x_re_q   [Latency-1];
  logic signed [      CsW-1:0] x_im_q   [Latency-1];
  logic signed [    SqInW-1:0] x_sum_q;
  logic signed [    SqInW-1:0] x_diff_q;
  logic signed [    SqInW-1:0] sq_a;
  logic signed [    SqInW-1:0] sq_b;
  logic signed [SqInW+SqLoW:0] sq_lo;
  logic signed [SqW-SqLoW-1:0] sq_hi;
  logic signed [      SqW-1:0] sq_prod;

  always_ff @(posedge clk_i) begin
    x_re_q[0] <= in_re_i;
    x_im_q[0] <= in_im_i;
    for (int i = 1; i < Latency - 1; i++) begin
      x_re_q[i] <= x_re_q[i-1];
      x_im_q[i] <= x_im_q[i-1];
    end
    x_sum_q  <= SqInW'(x_re_q[0]) + SqInW'(x_im_q[0]);
    x_diff_q <= SqInW'(x_re_q[0]) - SqInW'(x_im_q[0]);
  end

  assign sq_a = valid_q[1] ? x_sum_q : SqInW'(x_re_q[0]);
  assign sq_b = valid_q[1] ? x_diff_q : SqInW'(x_im_q[0]);

  tg_chan_mul2 #(
      .AW(SqInW),
      .BW(SqInW)
  ) u_mul_sq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_lo_i(sq_a),
      .a_hi_i(sq_a),
      .b_i   (sq_b),
      .lo_o  (sq_lo),
      .hi_o  (sq_hi)
  );

  assign sq_prod = (SqW'(sq_hi) <<< SqLoW) + SqW'(sq_lo);

  // ===========================================================================
  // Rescale the square
  // ===========================================================================

  // The cross product is ready in the sample's fourth cycle and the real
  // part in its fifth. Each result is held or delayed to the cycle that
  // uses it.
  logic signed [SqW:0] x2_re_sum;
  logic signed [SqW:0] x2_im_sum;
  logic signed [SqW:0] w_re_sum;
  logic signed [SqW:0] w_im_sum;
  logic signed [AcqW-1:0] x2_re_q[X2Delay];
  logic signed [AcqW-1:0] x2_im_q[X2Delay+1];
  logic signed [WW-1:0] w_re_q;
  logic signed [WW-1:0] w_im_q;

  assign x2_re_sum = (SqW + 1)'(sq_prod) + (SqW + 1)'(1 << (Sq2Shift - 1));
  assign x2_im_sum = ((SqW + 1)'(sq_prod) <<< 1) + (SqW + 1)'(1 << (Sq2Shift - 1));
  assign w_re_sum  = (SqW + 1)'(sq_prod) + (SqW + 1)'(1 << (WShift - 1));
  assign w_im_sum  = ((SqW + 1)'(sq_prod) <<< 1) + (SqW + 1)'(1 << (WShift - 1));

  always_ff @(posedge clk_i) begin
    x2_re_q[0] <= sat_out((QuW + 1)'(x2_re_sum >>> Sq2Shift));
    x2_im_q[0] <= sat_out((QuW + 1)'(x2_im_sum >>> Sq2Shift));
    for (int i = 1; i < X2Delay; i++) begin
      x2_re_q[i] <= x2_re_q[i-1];
    end
    for (int i = 1; i < X2Delay + 1; i++) begin
      x2_im_q[i] <= x2_im_q[i-1];
    end
    w_re_q <= sat_w(w_re_sum >>> WShift);
    if (valid_q[2]) begin
      w_im_q <= sat_w(w_im_sum >>> WShift);
    end
  end

  // ===========================================================================
  // Square of w
  // ===========================================================================

  logic signed [    QuInW-1:0] w_sum_q;
  logic signed [    QuInW-1:0] w_diff_q;
  logic signed [    QuInW-1:0] qu_a;
  logic signed [    QuInW-1:0] qu_b;
  logic signed [QuInW+QuLoW:0] qu_lo;
  logic signed [QuW-QuLoW-1:0] qu_hi;
  logic signed [      QuW-1:0] qu_prod;
  logic signed [        QuW:0] x4_re_sum;
  logic signed [        QuW:0] x4_im_sum;
  logic signed [     AcqW-1:0] x4_re_q;
  logic signed [     AcqW-1:0] x4_im_q;

  always_ff @(posedge clk_i) begin
    w_sum_q  <= QuInW'(w_re_q) + QuInW'(w_im_q);
    w_diff_q <= QuInW'(w_re_q) - QuInW'(w_im_q);
  end

  assign qu_a = valid_q[5] ? w_sum_q : QuInW'(w_re_q);
  assign qu_b = valid_q[5] ? w_diff_q : QuInW'(w_im_q);

  tg_chan_mul2 #(
      .AW(QuInW),
      .BW(QuInW)
  ) u_mul_qu (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_lo_i(qu_a),
      .a_hi_i(qu_a),
      .b_i   (qu_b),
      .lo_o  (qu_lo),
      .hi_o  (qu_hi)
  );

  assign qu_prod   = (QuW'(qu_hi) <<< QuLoW) + QuW'(qu_lo);
  assign x4_re_sum = (QuW + 1)'(qu_prod) + (QuW + 1)'(1 << (Qu4Shift - 1));
  assign x4_im_sum = ((QuW + 1)'(qu_prod) <<< 1) + (QuW + 1)'(1 << (Qu4Shift - 1));

  always_ff @(posedge clk_i) begin
    x4_re_q <= sat_out(x4_re_sum >>> Qu4Shift);
    if (valid_q[6]) begin
      x4_im_q <= sat_out(x4_im_sum >>> Qu4Shift);
    end
  end

  // ===========================================================================
  // Select
  // ===========================================================================

  logic signed [AcqW-1:0] out_re_q;
  logic signed [AcqW-1:0] out_im_q;

  always_ff @(posedge clk_i) begin
    unique case (law_q[Latency-2])
      PowerX2: begin
        out_re_q <= x2_re_q[X2Delay-1];
        out_im_q <= x2_im_q[X2Delay];
      end
      PowerX4: begin
        out_re_q <= x4_re_q;
        out_im_q <= x4_im_q;
      end
      default: begin
        out_re_q <= AcqW'(x_re_q[Latency-2]);
        out_im_q <= AcqW'(x_im_q[Latency-2]);
      end
    endcase
  end

  assign out_valid_o = valid_q[Latency-1];
  assign out_chan_o  = chan_q[Latency-1];
  assign out_tag_o   = tag_q[Latency-1];
  assign out_re_o    = out_re_q;
  assign out_im_o    = out_im_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(a_valid_known, out_valid_o)
  `TG_ASSERT_IMPL(a_law_known, in_valid_i, !$isunknown(in_law_i))
  `TG_ASSERT_IMPL(a_sample_spacing, in_valid_i, valid_q[2:0] == '0)

endmodule
