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
  localparam int unsigned MulStages = 2;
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

  logic signed [  CsW-1:0] x_re_q   [Latency-1];
  logic signed [  CsW-1:0] x_im_q   [Latency-1];
  logic signed [SqInW-1:0] x_sum_q;
  logic signed [SqInW-1:0] x_diff_q;
  logic signed [  SqW-1:0] sq_re;
  logic signed [2*CsW-1:0] sq_cross;
  logic signed [    SqW:0] sq_im;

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

  tg_mul #(
      .AW    (SqInW),
      .BW    (SqInW),
      .Stages(MulStages)
  ) u_mul_sq_re (
      .clk_i(clk_i),
      .a_i  (x_sum_q),
      .b_i  (x_diff_q),
      .p_o  (sq_re)
  );

  tg_mul #(
      .AW    (CsW),
      .BW    (CsW),
      .Stages(MulStages)
  ) u_mul_sq_im (
      .clk_i(clk_i),
      .a_i  (x_re_q[1]),
      .b_i  (x_im_q[1]),
      .p_o  (sq_cross)
  );

  assign sq_im = (SqW + 1)'(sq_cross) <<< 1;

  // ===========================================================================
  // Rescale the square
  // ===========================================================================

  logic signed [SqW:0]    sq_re_wide;
  logic signed [SqW:0]    x2_re_round;
  logic signed [SqW:0]    x2_im_round;
  logic signed [SqW:0]    w_re_round;
  logic signed [SqW:0]    w_im_round;
  logic signed [AcqW-1:0] x2_re_q [X2Delay];
  logic signed [AcqW-1:0] x2_im_q [X2Delay];
  logic signed [WW-1:0]   w_re_q;
  logic signed [WW-1:0]   w_im_q;

  assign sq_re_wide  = (SqW + 1)'(sq_re);
  assign x2_re_round = (sq_re_wide + (SqW + 1)'(1 << (Sq2Shift - 1))) >>> Sq2Shift;
  assign x2_im_round = (sq_im + (SqW + 1)'(1 << (Sq2Shift - 1))) >>> Sq2Shift;
  assign w_re_round  = (sq_re_wide + (SqW + 1)'(1 << (WShift - 1))) >>> WShift;
  assign w_im_round  = (sq_im + (SqW + 1)'(1 << (WShift - 1))) >>> WShift;

  always_ff @(posedge clk_i) begin
    x2_re_q[0] <= sat_out((QuW + 1)'(x2_re_round));
    x2_im_q[0] <= sat_out((QuW + 1)'(x2_im_round));
    for (int i = 1; i < X2Delay; i++) begin
      x2_re_q[i] <= x2_re_q[i-1];
      x2_im_q[i] <= x2_im_q[i-1];
    end
    w_re_q <= sat_w(w_re_round);
    w_im_q <= sat_w(w_im_round);
  end

  // ===========================================================================
  // Square of w
  // ===========================================================================

  logic signed [QuInW-1:0] w_sum_q;
  logic signed [QuInW-1:0] w_diff_q;
  logic signed [   WW-1:0] w_re_d_q;
  logic signed [   WW-1:0] w_im_d_q;
  logic signed [  QuW-1:0] qu_re;
  logic signed [ 2*WW-1:0] qu_cross;
  logic signed [    QuW:0] qu_re_wide;
  logic signed [    QuW:0] qu_im;
  logic signed [    QuW:0] x4_re_round;
  logic signed [    QuW:0] x4_im_round;
  logic signed [ AcqW-1:0] x4_re_q;
  logic signed [ AcqW-1:0] x4_im_q;

  always_ff @(posedge clk_i) begin
    w_sum_q  <= QuInW'(w_re_q) + QuInW'(w_im_q);
    w_diff_q <= QuInW'(w_re_q) - QuInW'(w_im_q);
    w_re_d_q <= w_re_q;
    w_im_d_q <= w_im_q;
  end

  tg_mul #(
      .AW    (QuInW),
      .BW    (QuInW),
      .Stages(MulStages)
  ) u_mul_qu_re (
      .clk_i(clk_i),
      .a_i  (w_sum_q),
      .b_i  (w_diff_q),
      .p_o  (qu_re)
  );

  tg_mul #(
      .AW    (WW),
      .BW    (WW),
      .Stages(MulStages)
  ) u_mul_qu_im (
      .clk_i(clk_i),
      .a_i  (w_re_d_q),
      .b_i  (w_im_d_q),
      .p_o  (qu_cross)
  );

  assign qu_re_wide  = (QuW + 1)'(qu_re);
  assign qu_im       = (QuW + 1)'(qu_cross) <<< 1;
  assign x4_re_round = (qu_re_wide + (QuW + 1)'(1 << (Qu4Shift - 1))) >>> Qu4Shift;
  assign x4_im_round = (qu_im + (QuW + 1)'(1 << (Qu4Shift - 1))) >>> Qu4Shift;

  always_ff @(posedge clk_i) begin
    x4_re_q <= sat_out(x4_re_round);
    x4_im_q <= sat_out(x4_im_round);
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
        out_im_q <= x2_im_q[X2Delay-1];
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

endmodule
