// -----------------------------------------------------------------------------
// tg_sincos.sv : sine and cosine generator, quarter-wave table
// -----------------------------------------------------------------------------

module tg_sincos
  import tg_pkg::*;
(
    input  logic                           clk_i,
    input  logic        [SinCosPhaseW-1:0] phase_i,
    output logic signed [     SinCosW-1:0] sin_o,
    output logic signed [     SinCosW-1:0] cos_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int IndexW = 8;  // table address
  localparam int ResidW = SinCosPhaseW - 2 - IndexW;  // phase below the table step
  localparam int TableW = SinCosW - 1;  // unsigned table value
  localparam int SlopeW = 18;  // residual angle operand
  localparam int PiConstW = 17;
  localparam int PiShift = 6;
  localparam int ProdW = SinCosW + SlopeW;
  localparam int FracW = 25;  // product fraction bits
  localparam int SumW = SinCosW + FracW;

  // residual angle in radians is slope / 2^FracW, slope = d * round(pi * 2^14) / 2^6
  localparam logic signed [PiConstW:0] PiConst = 18'sd51472;

  // ===========================================================================
  // Stage 1: phase register
  // ===========================================================================

  logic [SinCosPhaseW-1:0] phase_q;

  always_ff @(posedge clk_i) begin
    phase_q <= phase_i;
  end

  logic [       1:0] quadrant;
  logic [IndexW-1:0] index;
  logic [ResidW-1:0] resid;

  assign quadrant = phase_q[SinCosPhaseW-1-:2];
  assign index    = phase_q[ResidW+:IndexW];
  assign resid    = phase_q[ResidW-1:0];

  // ===========================================================================
  // Stage 2: table read and residual angle
  // ===========================================================================

  logic [TableW-1:0] sin_tab;
  logic [TableW-1:0] cos_tab;

  // The table is sampled at step centres, so cos at entry i is sin at entry
  // 255 - i, which is the inverted address. In odd quadrants the two ports
  // swap addresses, so that the slope operands of stage 3 come straight from
  // the table registers and no quadrant select precedes the multipliers.
  logic [IndexW-1:0] first_addr;
  logic [IndexW-1:0] second_addr;

  assign first_addr  = quadrant[0] ? ~index : index;
  assign second_addr = quadrant[0] ? index : ~index;

  tg_sincos_table u_table (
      .clk_i     (clk_i),
      .sin_addr_i(first_addr),
      .cos_addr_i(second_addr),
      .sin_data_o(sin_tab),
      .cos_data_o(cos_tab)
  );

  logic signed [           ResidW:0] delta;
  // verilator lint_off UNUSEDSIGNAL
  // only the bits of the scaled angle kept in the slope registers are used
  logic signed [ResidW+PiConstW+1:0] slope_full;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [         SlopeW-1:0] slope_sin_q;
  logic signed [         SlopeW-1:0] slope_cos_q;
  logic        [                1:0] quadrant2_q;

  // offset from the step centre, -128 to 127
  assign delta      = $signed({1'b0, resid}) - $signed((ResidW + 1)'(1 << (ResidW - 1)));
  assign slope_full = delta * PiConst;

  // Each product reads its own copy of the slope, because one register driving
  // both multipliers sets the worst path of the channel mixer. The keep
  // attribute stops synthesis from merging the two.
  (* keep *)
  always_ff @(posedge clk_i) begin
    slope_sin_q <= slope_full[PiShift+:SlopeW];
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    slope_cos_q <= slope_full[PiShift+:SlopeW];
  end

  always_ff @(posedge clk_i) begin
    quadrant2_q <= quadrant;
  end

  // ===========================================================================
  // Stage 3: first-order correction products
  // ===========================================================================

  logic signed [SinCosW-1:0] first_pos;
  logic signed [SinCosW-1:0] second_pos;
  logic signed [SinCosW-1:0] sin_base_d;
  logic signed [SinCosW-1:0] cos_base_d;

  // first_pos holds sin_q and second_pos cos_q up to sign, where (sin_q,
  // cos_q) is (s, c), (c, -s), (-s, -c) or (-c, s) in quadrant q, and
  // sin = sin_q + cos_q * angle, cos = cos_q - sin_q * angle
  assign first_pos  = $signed({1'b0, sin_tab});
  assign second_pos = $signed({1'b0, cos_tab});

  assign sin_base_d = quadrant2_q[1] ? -first_pos : first_pos;
  assign cos_base_d = (quadrant2_q == 2'd1 || quadrant2_q == 2'd2) ? -second_pos : second_pos;

  logic signed [SinCosW-1:0] sin_base_q;
  logic signed [SinCosW-1:0] cos_base_q;
  logic signed [  ProdW-1:0] sin_prod_q;
  logic signed [  ProdW-1:0] cos_prod_q;
  logic                      sin_sub_q;
  logic                      cos_sub_q;

  always_ff @(posedge clk_i) begin
    sin_base_q <= sin_base_d;
    cos_base_q <= cos_base_d;
    sin_prod_q <= second_pos * slope_sin_q;
    cos_prod_q <= first_pos * slope_cos_q;
    sin_sub_q  <= quadrant2_q inside {2'd1, 2'd2};
    cos_sub_q  <= quadrant2_q inside {2'd0, 2'd1};
  end

  // ===========================================================================
  // Stage 4: sum and round
  // ===========================================================================

  localparam logic signed [SumW-1:0] Half = SumW'(1) <<< (FracW - 1);

  // verilator lint_off UNUSEDSIGNAL
  // the fraction bits only round the result
  logic signed [SumW-1:0] sin_sum;
  logic signed [SumW-1:0] cos_sum;
  // verilator lint_on UNUSEDSIGNAL

  assign sin_sum = sin_sub_q ? (SumW'(sin_base_q) <<< FracW) + Half - SumW'(sin_prod_q)
                             : (SumW'(sin_base_q) <<< FracW) + Half + SumW'(sin_prod_q);
  assign cos_sum = cos_sub_q ? (SumW'(cos_base_q) <<< FracW) + Half - SumW'(cos_prod_q)
                             : (SumW'(cos_base_q) <<< FracW) + Half + SumW'(cos_prod_q);

  always_ff @(posedge clk_i) begin
    sin_o <= sin_sum[FracW+:SinCosW];
    cos_o <= cos_sum[FracW+:SinCosW];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_INIT(a_widths, ResidW == 8 && SinCosW == 16)

  `TG_ASSERT_IMPL(a_known, !$isunknown($past(phase_i, SinCosLat)), !$isunknown({sin_o, cos_o}),
                  clk_i, 1'b1)

  // the first-order term never carries the sum past full scale
  localparam logic signed [SinCosW-1:0] MinValue = {1'b1, {(SinCosW - 1) {1'b0}}};

  `TG_ASSERT_IMPL(a_sin_range, !$isunknown(sin_o), sin_o != MinValue, clk_i, 1'b1)
  `TG_ASSERT_IMPL(a_cos_range, !$isunknown(cos_o), cos_o != MinValue, clk_i, 1'b1)

endmodule
