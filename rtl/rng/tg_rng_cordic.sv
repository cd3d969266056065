// -----------------------------------------------------------------------------
// tg_rng_cordic.sv : iterative CORDIC, angle and magnitude
// -----------------------------------------------------------------------------

module tg_rng_cordic
  import tg_pkg::*;
#(
    parameter int InW = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  start_i,
    input logic signed [InW-1:0] x_i,
    input logic signed [InW-1:0] y_i,

    output logic                busy_o,
    output logic                done_o,
    output logic        [InW:0] mag_o,
    output logic signed [ 31:0] angle_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int Iter = CordicIter;
  localparam int GuardW = 3;
  localparam int DataW = InW + 1 + GuardW;
  localparam int AngleW = 32;
  localparam int MagOpW = InW + 2;
  localparam int MagLoW = 17;
  localparam int MagHiW = MagOpW - MagLoW;
  localparam int MagConstW = 18;
  localparam int MagSumW = MagHiW + MagConstW + 1;
  localparam int MagIter = Iter - 2;
  localparam int CountW = 5;
  localparam int NumSlice = 3;
  localparam int SliceW = DataW / NumSlice;

  // step counts after the start
  localparam logic [CountW-1:0] MagTake = CountW'(MagIter);
  localparam logic [CountW-1:0] MagHiFeed = MagTake + CountW'(1);
  localparam logic [CountW-1:0] MagLoFeed = MagTake + CountW'(2);
  localparam logic [CountW-1:0] MagHiOut = MagHiFeed + CountW'(2);
  localparam logic [CountW-1:0] MagLoOut = MagLoFeed + CountW'(2);
  localparam logic [CountW-1:0] AngleTake = CountW'(Iter);
  localparam logic [CountW-1:0] AngleSum = AngleTake + CountW'(1);
  localparam logic [CountW-1:0] LastCount = MagLoOut + CountW'(1);

  localparam logic [Iter:0][AngleW-1:0] Atan = CordicAtan;
  localparam logic signed [MagConstW-1:0] MagConst = CordicMagConst;

  // ===========================================================================
  // Step counter
  // ===========================================================================

  logic              busy_q;
  logic [CountW-1:0] count_q;
  logic              last;

  assign last = busy_q && (count_q == LastCount);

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

  // The shift of each rotation is held one-hot, bit j for a shift of j + 1,
  // in a copy for each slice of each operand, so every select bit drives one
  // slice only and the shifters are a single AND-OR level. The bit leaves
  // the register after the last rotation, when the shifters are not used.
  logic [NumSlice-1:0][Iter-1:0] shift_x_q;
  logic [NumSlice-1:0][Iter-1:0] shift_y_q;

  for (genvar s = 0; s < NumSlice; s++) begin : g_shift
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shift_x_q[s] <= Iter'(1);
      end else if (start_i) begin
        shift_x_q[s] <= Iter'(1);
      end else if (busy_q && !last) begin
        shift_x_q[s] <= shift_x_q[s] << 1;
      end
    end

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shift_y_q[s] <= Iter'(1);
      end else if (start_i) begin
        shift_y_q[s] <= Iter'(1);
      end else if (busy_q && !last) begin
        shift_y_q[s] <= shift_y_q[s] << 1;
      end
    end
  end

  // The sign fill of each shift is held as a mask of the top bits, so the
  // sign bit of an operand drives one gate per filled bit and not one in
  // every shifter term.
  logic [Iter-1:0] fill_x_q;
  logic [Iter-1:0] fill_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_x_q <= Iter'(1) << (Iter - 1);
      fill_y_q <= Iter'(1) << (Iter - 1);
    end else if (start_i) begin
      fill_x_q <= Iter'(1) << (Iter - 1);
      fill_y_q <= Iter'(1) << (Iter - 1);
    end else if (busy_q && !last) begin
      fill_x_q <= {1'b1, fill_x_q[Iter-1:1]};
      fill_y_q <= {1'b1, fill_y_q[Iter-1:1]};
    end
  end

  // ===========================================================================
  // Rotation
  // ===========================================================================

  logic        [   InW-1:0] abs_x;
  logic        [   InW-1:0] abs_y;
  logic                     swap;
  logic signed [ DataW-1:0] x_q;
  logic signed [ DataW-1:0] y_q;
  logic        [AngleW-1:0] z_q;
  logic        [       2:0] octant_q;
  logic                     up_x_q;
  logic                     up_y_q;
  logic                     up_z_q;
  logic signed [ DataW-1:0] x_shift;
  logic signed [ DataW-1:0] y_shift;
  logic signed [ DataW-1:0] y_next;
  logic        [AngleW-1:0] atan;
  logic                     rotate;

  assign abs_x = x_i[InW-1] ? ~x_i : x_i;
  assign abs_y = y_i[InW-1] ? ~y_i : y_i;
  assign swap  = abs_y > abs_x;

  logic [NumSlice-1:0][DataW-1:0] x_shift_slice;
  logic [NumSlice-1:0][DataW-1:0] y_shift_slice;
  logic [   DataW-1:0]            x_fill;
  logic [   DataW-1:0]            y_fill;

  assign x_fill = {fill_x_q & {Iter{x_q[DataW-1]}}, (DataW - Iter)'(0)};
  assign y_fill = {fill_y_q & {Iter{y_q[DataW-1]}}, (DataW - Iter)'(0)};

  for (genvar s = 0; s < NumSlice; s++) begin : g_slice
    localparam int Lo = s * SliceW;
    localparam int Width = (s == NumSlice - 1) ? DataW - Lo : SliceW;

    always_comb begin
      x_shift_slice[s] = x_fill;
      y_shift_slice[s] = y_fill;
      for (int j = 0; j < Iter; j++) begin
        if (shift_x_q[s][j]) x_shift_slice[s] |= x_q >> (j + 1);
        if (shift_y_q[s][j]) y_shift_slice[s] |= y_q >> (j + 1);
      end
    end

    assign x_shift[Lo+:Width] = x_shift_slice[s][Lo+:Width];
    assign y_shift[Lo+:Width] = y_shift_slice[s][Lo+:Width];
  end
  assign atan   = Atan[count_q[$clog2(Iter)-1:0]];
  assign rotate = busy_q && (count_q < CountW'(Iter));
  assign y_next = up_y_q ? y_q - x_shift : y_q + x_shift;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      x_q      <= {1'b0, swap ? abs_y : abs_x, GuardW'(0)};
      y_q      <= {1'b0, swap ? abs_x : abs_y, GuardW'(0)};
      z_q      <= '0;
      octant_q <= {x_i[InW-1], y_i[InW-1], swap};
    end else if (rotate) begin
      x_q <= up_x_q ? x_q + y_shift : x_q - y_shift;
      y_q <= y_next;
      z_q <= up_z_q ? z_q + atan : z_q - atan;
    end
  end

  // rotation direction, the sign of y copied per operand
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      up_x_q <= 1'b1;
    end else if (rotate) begin
      up_x_q <= !y_next[DataW-1];
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      up_y_q <= 1'b1;
    end else if (rotate) begin
      up_y_q <= !y_next[DataW-1];
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      up_z_q <= 1'b1;
    end else if (rotate) begin
      up_z_q <= !y_next[DataW-1];
    end
  end

  // ===========================================================================
  // Magnitude
  // ===========================================================================

  // The gain correction takes the high and the low half of x through one
  // multiplier on consecutive cycles.
  logic        [        MagOpW-1:0] mag_op_q;
  logic        [          MagLoW:0] mag_feed;
  logic signed [MagLoW+MagConstW:0] mag_prod;
  logic signed [MagHiW+MagConstW:0] mag_hi_q;
  logic        [MagLoW+MagConstW:0] mag_lo_bits;
  logic        [       MagSumW-1:0] mag_sum;
  logic        [             InW:0] mag_q;
  logic                             unused_mag;

  always_ff @(posedge clk_i) begin
    if (busy_q && count_q == MagTake) begin
      mag_op_q <= x_q[GuardW-2+:MagOpW];
    end
  end

  assign mag_feed = (count_q == MagHiFeed) ? (MagLoW + 1)'(mag_op_q[MagLoW+:MagHiW])
                                           : {1'b0, mag_op_q[MagLoW-1:0]};

  tg_mul #(
      .AW    (MagLoW + 1),
      .BW    (MagConstW),
      .Stages(2)
  ) u_mag_mul (
      .clk_i(clk_i),
      .a_i  ($signed(mag_feed)),
      .b_i  (MagConst),
      .p_o  (mag_prod)
  );

  assign mag_lo_bits = mag_prod;
  assign mag_sum     = MagSumW'(mag_hi_q) + MagSumW'(mag_lo_bits[MagLoW+:MagConstW+1]);
  assign unused_mag  = ^{mag_lo_bits[MagLoW-1:0], mag_sum[1:0], mag_sum[MagSumW-1]};

  always_ff @(posedge clk_i) begin
    if (busy_q && count_q == MagHiOut) begin
      mag_hi_q <= (MagHiW + MagConstW + 1)'(mag_prod);
    end
    if (busy_q && count_q == MagLoOut) begin
      mag_q <= mag_sum[2+:InW+1];
    end
  end

  // ===========================================================================
  // Angle
  // ===========================================================================

  localparam logic [15:0][AngleW-1:0] Unfold = CordicUnfold;

  // The octant offset and the folded angle are registered a cycle before
  // their sum.
  logic [       3:0] key;
  logic              flip;
  logic [AngleW-1:0] unfold_q;
  logic [AngleW-1:0] fold_q;
  logic [AngleW-1:0] angle_q;

  assign key  = {octant_q, !y_q[DataW-1]};
  assign flip = ^octant_q;

  always_ff @(posedge clk_i) begin
    if (busy_q && count_q == AngleTake) begin
      unfold_q <= Unfold[key];
      fold_q   <= flip ? ~z_q : z_q;
    end
    if (busy_q && count_q == AngleSum) begin
      angle_q <= unfold_q + fold_q;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign busy_o  = busy_q;
  assign done_o  = last;
  assign mag_o   = mag_q;
  assign angle_o = angle_q;

  `TG_ASSERT_INIT(a_input_width, InW >= 16 && InW <= 32)
  `TG_ASSERT_INIT(a_steps_fit, LastCount > AngleSum)
  `TG_ASSERT_IMPL(a_start_when_free, start_i, !busy_q || last)
  `TG_ASSERT_IMPL(a_x_positive, busy_q && count_q == AngleTake, !x_q[DataW-1])
  `TG_ASSERT_IMPL(a_result_known, done_o, !$isunknown({angle_o, mag_o}))
  `TG_ASSERT_IMPL(a_shift_onehot, rotate,
                  shift_x_q == {NumSlice{Iter'(1) << count_q}} && shift_y_q == shift_x_q)
  `TG_ASSERT_IMPL(a_fill_mask, rotate,
                  fill_x_q == ~(Iter'('1) >> (count_q + 1)) && fill_y_q == fill_x_q)
  `TG_ASSERT_IMPL(a_up_copies, busy_q, {up_x_q, up_y_q, up_z_q} == {3{!y_q[DataW-1]}})
  `TG_ASSERT_IMPL(a_mag_range, done_o, mag_o <= {1'b1, InW'(0)})

endmodule
