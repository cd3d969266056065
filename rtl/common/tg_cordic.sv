// -----------------------------------------------------------------------------
// tg_cordic.sv : pipelined vectoring CORDIC, angle and magnitude
// -----------------------------------------------------------------------------

module tg_cordic
  import tg_pkg::*;
#(
    parameter int InW = 32
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic signed [InW-1:0] x_i,
    input  logic signed [InW-1:0] y_i,
    output logic                  valid_o,
    output logic        [  InW:0] mag_o,
    output logic signed [   31:0] angle_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int Iter = CordicIter;
  localparam int GuardW = 3;  // fraction bits of x and y
  localparam int DataW = InW + 1 + GuardW;
  localparam int AngleW = 32;  // cycles Q0.32
  localparam int MagOpW = InW + 2;  // x with two fraction bits
  localparam int MagLoW = 17;
  localparam int MagHiW = MagOpW - MagLoW;
  localparam int MagConstW = 18;
  localparam int MagIter = Iter - 2;  // x taken after this iteration

  localparam logic [Iter:0][AngleW-1:0] Atan = CordicAtan;
  localparam logic signed [MagConstW-1:0] MagConst = CordicMagConst;

  // ===========================================================================
  // Valid pipe
  // ===========================================================================

  logic [CordicLat-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[CordicLat-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[CordicLat-1];

  // ===========================================================================
  // Octant fold
  // ===========================================================================

  // One's complement absolute values keep the fold to one adder, the compare.
  // A negative input is taken 1 LSB closer to zero.
  logic [InW-1:0] abs_x;
  logic [InW-1:0] abs_y;
  logic           swap;

  assign abs_x = x_i[InW-1] ? ~x_i : x_i;
  assign abs_y = y_i[InW-1] ? ~y_i : y_i;
  assign swap  = abs_y > abs_x;

  logic signed [ DataW-1:0] x_q     [Iter+1];
  logic signed [ DataW-1:0] y_q     [Iter+1];
  logic        [AngleW-1:0] z_q     [Iter+1];
  logic        [       2:0] octant_q[Iter+1];  // {neg x, neg y, swap}

  always_ff @(posedge clk_i) begin
    x_q[0]      <= {1'b0, swap ? abs_y : abs_x, GuardW'(0)};
    y_q[0]      <= {1'b0, swap ? abs_x : abs_y, GuardW'(0)};
    z_q[0]      <= '0;
    octant_q[0] <= {x_i[InW-1], y_i[InW-1], swap};
  end

  // ===========================================================================
  // Micro-rotations
  // ===========================================================================

  // The direction of each stage (the sign of y) is held in one register per
  // operand, loaded with y and kept apart, so no register drives all three
  // adders. The folded y is never negative, so the first stage turns up.
  localparam int DirCopies = 3;  // x, y, z

  logic        [ Iter-1:1][DirCopies-1:0] dir_q;
  logic        [ Iter-1:0][DirCopies-1:0] dir;
  logic signed [DataW-1:0]                y_next[Iter];

  assign dir[0] = '0;

  // Each copy is a register of its own, because synthesis folds equal bits of
  // one register into one.
  for (genvar j = 1; j < Iter; j++) begin : g_dir
    assign dir[j] = dir_q[j];

    for (genvar k = 0; k < DirCopies; k++) begin : g_copy
      (* keep *)
      always_ff @(posedge clk_i) begin
        dir_q[j][k] <= y_next[j-1][DataW-1];
      end
    end
  end

  for (genvar j = 0; j < Iter; j++) begin : g_iter
    localparam int Shift = j + 1;

    assign y_next[j] = !dir[j][1] ? y_q[j] - (x_q[j] >>> Shift) : y_q[j] + (x_q[j] >>> Shift);

    always_ff @(posedge clk_i) begin
      x_q[j+1]      <= !dir[j][0] ? x_q[j] + (y_q[j] >>> Shift) : x_q[j] - (y_q[j] >>> Shift);
      y_q[j+1]      <= y_next[j];
      z_q[j+1]      <= !dir[j][2] ? z_q[j] + Atan[j] : z_q[j] - Atan[j];
      octant_q[j+1] <= octant_q[j];
    end
  end

  // ===========================================================================
  // Magnitude
  // ===========================================================================

  // verilator lint_off UNUSEDSIGNAL
  // x is positive and below 2^(InW+GuardW), so its sign and lowest guard bit
  // are dropped
  logic [ DataW-1:0] mag_x;
  // verilator lint_on UNUSEDSIGNAL
  logic [MagOpW-1:0] mag_op;

  assign mag_x  = x_q[MagIter];
  assign mag_op = mag_x[GuardW-2+:MagOpW];

  logic signed [MagHiW+MagConstW:0] mag_hi_prod;
  logic signed [MagLoW+MagConstW:0] mag_lo_prod;

  tg_mul #(
      .AW    (MagHiW + 1),
      .BW    (MagConstW),
      .Stages(2)
  ) u_mag_hi (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, mag_op[MagLoW+:MagHiW]})),
      .b_i  (MagConst),
      .p_o  (mag_hi_prod)
  );

  tg_mul #(
      .AW    (MagLoW + 1),
      .BW    (MagConstW),
      .Stages(2)
  ) u_mag_lo (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, mag_op[MagLoW-1:0]})),
      .b_i  (MagConst),
      .p_o  (mag_lo_prod)
  );

  // The low partial product adds only below the high one, so the sum starts at
  // bit MagLoW and stays within one 36-bit adder.
  localparam int MagSumW = MagHiW + MagConstW + 1;

  // verilator lint_off UNUSEDSIGNAL
  // the low bits of the low partial product and the two fraction bits are
  // truncated
  logic [MagLoW+MagConstW:0] mag_lo_bits;
  logic [       MagSumW-1:0] mag_sum;
  // verilator lint_on UNUSEDSIGNAL

  assign mag_lo_bits = mag_lo_prod;
  assign mag_sum     = MagSumW'(mag_hi_prod) + MagSumW'(mag_lo_bits[MagLoW+:MagConstW+1]);

  always_ff @(posedge clk_i) begin
    mag_o <= mag_sum[2+:InW+1];
  end

  // ===========================================================================
  // Angle
  // ===========================================================================

  localparam logic [15:0][AngleW-1:0] Unfold = CordicUnfold;

  logic [3:0] key;
  logic       flip;

  assign key  = {octant_q[Iter], !y_q[Iter][DataW-1]};
  assign flip = ^octant_q[Iter];

  always_ff @(posedge clk_i) begin
    angle_o <= Unfold[key] + (flip ? ~z_q[Iter] : z_q[Iter]);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_INIT(a_input_width, InW >= 16 && InW <= 32)
  `TG_ASSERT_INIT(a_latency, CordicLat == Iter + 2)

  `TG_ASSERT_KNOWN(a_valid_known, valid_o)
  `TG_ASSERT_IMPL(a_result_known, valid_o, !$isunknown({angle_o, mag_o}))
  `TG_ASSERT_IMPL(a_x_positive, valid_q[Iter], !x_q[Iter][DataW-1])
  `TG_ASSERT_IMPL(a_dir_copies, valid_q[Iter-1], dir_q[Iter-1] == {DirCopies{y_q[Iter-1][DataW-1]}})
  `TG_ASSERT_IMPL(a_mag_range, valid_o, mag_o <= {1'b1, InW'(0)})

endmodule
