// -----------------------------------------------------------------------------
// tg_chan_lane.sv : mixer lane with two NCOs and CIC integrators
// -----------------------------------------------------------------------------

module tg_chan_lane
  import tg_pkg::*;
#(
    parameter int unsigned TagW = 4,
    parameter int unsigned CicW = 26
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   load_i,
    input logic                   advance_i,
    input logic signed [ BbW-1:0] re_i,
    input logic signed [ BbW-1:0] im_i,
    input logic        [TagW-1:0] tag_i,

    input  logic        [         1:0]                 enable_i,
    input  logic        [         1:0]                 freq_we_i,
    input  logic signed [NcoFreqW-1:0]                 freq_i,
    output logic        [         1:0][CarrPhaseW-1:0] carr_phase_o,

    output logic                   out_sub_o,
    output logic        [TagW-1:0] out_tag_o,
    output logic signed [CicW-1:0] out_re_o,
    output logic signed [CicW-1:0] out_im_o
);

  `include "tg_assert.svh"

  localparam int unsigned CicOrder = 4;
  localparam int unsigned MixW = 18;
  localparam int unsigned ProdW = BbW + SinCosW;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned MixShift = SinCosW - 1;
  localparam int unsigned AlignLat = SinCosLat;
  localparam int unsigned MulStages = 2;

  // ===========================================================================
  // Sample hold and lane sequence
  // ===========================================================================

  logic signed [ BbW-1:0] x_re_q;
  logic signed [ BbW-1:0] x_im_q;
  logic        [TagW-1:0] x_tag_q;
  logic                   step0_q;
  logic                   step1_q;
  logic        [     1:0] advance_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      x_re_q <= re_i;
      x_im_q <= im_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_tag_q   <= '0;
      step0_q   <= 1'b0;
      step1_q   <= 1'b0;
      advance_q <= '0;
    end else begin
      if (load_i) begin
        x_tag_q <= tag_i;
      end
      step0_q   <= load_i;
      step1_q   <= step0_q;
      advance_q <= {advance_q[0], load_i && advance_i};
    end
  end

  // ===========================================================================
  // NCOs
  // ===========================================================================

  logic [1:0][NcoPhaseW-1:0] phase;
  logic [SinCosPhaseW-1:0] phase_sel;
  logic signed [SinCosW-1:0] sin_val;
  logic signed [SinCosW-1:0] cos_val;

  for (genvar s = 0; s < 2; s++) begin : g_nco
    tg_chan_nco u_nco (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .enable_i    (enable_i[s]),
        .freq_we_i   (freq_we_i[s]),
        .freq_i      (freq_i),
        .step_i      (advance_q[s]),
        .phase_o     (phase[s]),
        .carr_phase_o(carr_phase_o[s])
    );
  end

  assign phase_sel = step1_q ? phase[1][NcoPhaseW-1-:SinCosPhaseW]
                             : phase[0][NcoPhaseW-1-:SinCosPhaseW];

  tg_sincos u_sincos (
      .clk_i  (clk_i),
      .phase_i(phase_sel),
      .sin_o  (sin_val),
      .cos_o  (cos_val)
  );

  // ===========================================================================
  // Align sample with sine and cosine
  // ===========================================================================

  logic signed [     BbW-1:0] align_re_q  [AlignLat];
  logic signed [     BbW-1:0] align_im_q  [AlignLat];
  logic        [    TagW-1:0] align_tag_q [AlignLat];
  logic        [AlignLat-1:0] align_sub_q;

  always_ff @(posedge clk_i) begin
    align_re_q[0] <= x_re_q;
    align_im_q[0] <= x_im_q;
    for (int i = 1; i < AlignLat; i++) begin
      align_re_q[i] <= align_re_q[i-1];
      align_im_q[i] <= align_im_q[i-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_tag_q <= '{default: '0};
      align_sub_q <= '0;
    end else begin
      align_tag_q[0] <= x_tag_q;
      for (int i = 1; i < AlignLat; i++) begin
        align_tag_q[i] <= align_tag_q[i-1];
      end
      align_sub_q <= {align_sub_q[AlignLat-2:0], step1_q};
    end
  end

  // ===========================================================================
  // Complex mixer
  // ===========================================================================

  // The complex product takes three real products, p0 = C (a + b),
  // p1 = a (S + C) and p2 = b (C - S), so that re = p0 - p2 and
  // im = p0 - p1 exactly. The pre-adds sit in front of the multipliers'
  // operand registers. Each product comes as two half products, which are
  // added in the next stage, because a full product does not fit one cycle
  // at the slow corner.
  localparam int unsigned NumProd = 3;
  localparam int unsigned OpW = BbW + 1;
  localparam int unsigned TrigW = SinCosW + 1;
  localparam int unsigned GaussW = OpW + TrigW;
  localparam int unsigned LoW = TrigW / 2;
  localparam int unsigned HiW = TrigW - LoW;

  logic signed [BbW-1:0] mix_re;
  logic signed [BbW-1:0] mix_im;
  logic signed [OpW-1:0] mul_a[NumProd];
  logic signed [TrigW-1:0] mul_b[NumProd];
  logic signed [GaussW-1:0] prod_q[NumProd];

  assign mix_re   = align_re_q[AlignLat-1];
  assign mix_im   = align_im_q[AlignLat-1];
  assign mul_a[0] = OpW'(mix_re) + OpW'(mix_im);
  assign mul_b[0] = TrigW'(cos_val);
  assign mul_a[1] = OpW'(mix_re);
  assign mul_b[1] = TrigW'(sin_val) + TrigW'(cos_val);
  assign mul_a[2] = OpW'(mix_im);
  assign mul_b[2] = TrigW'(cos_val) - TrigW'(sin_val);

  for (genvar k = 0; k < NumProd; k++) begin : g_prod
    logic signed [  OpW+LoW:0] prod_lo;
    logic signed [OpW+HiW-1:0] prod_hi;

    tg_chan_mul2 #(
        .AW(OpW),
        .BW(TrigW)
    ) u_mul (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_lo_i(mul_a[k]),
        .a_hi_i(mul_a[k]),
        .b_i   (mul_b[k]),
        .lo_o  (prod_lo),
        .hi_o  (prod_hi)
    );

    always_ff @(posedge clk_i) begin
      prod_q[k] <= (GaussW'(prod_hi) <<< LoW) + GaussW'(prod_lo);
    end
  end

  // The sum and the rounding constant form one adder, in the stage that
  // held the sum alone before the products were split.
  localparam logic signed [SumW-1:0] Half = SumW'(1 << (MixShift - 1));

  logic        [MulStages-1:0] mul_sub_q;
  logic        [     TagW-1:0] mul_tag_q     [MulStages];
  logic                        sum_sub_q;
  logic        [     TagW-1:0] sum_tag_q;
  logic signed [     SumW-1:0] round_re;
  logic signed [     SumW-1:0] round_im;
  logic signed [     MixW-1:0] mix_out_re_q;
  logic signed [     MixW-1:0] mix_out_im_q;
  logic                        mix_out_sub_q;
  logic        [     TagW-1:0] mix_out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_tag_q     <= '{default: '0};
      sum_tag_q     <= '0;
      mix_out_tag_q <= '0;
      mul_sub_q     <= '0;
      sum_sub_q     <= 1'b0;
      mix_out_sub_q <= 1'b0;
    end else begin
      mul_tag_q[0] <= align_tag_q[AlignLat-1];
      for (int i = 1; i < MulStages; i++) begin
        mul_tag_q[i] <= mul_tag_q[i-1];
      end
      sum_tag_q     <= mul_tag_q[MulStages-1];
      mix_out_tag_q <= sum_tag_q;
      mul_sub_q     <= {mul_sub_q[MulStages-2:0], align_sub_q[AlignLat-1]};
      sum_sub_q     <= mul_sub_q[MulStages-1];
      mix_out_sub_q <= sum_sub_q;
    end
  end

  // round half up to 18 bits
  assign round_re = SumW'(prod_q[0]) - SumW'(prod_q[2]) + Half;
  assign round_im = SumW'(prod_q[0]) - SumW'(prod_q[1]) + Half;

  always_ff @(posedge clk_i) begin
    mix_out_re_q <= MixW'(round_re >>> MixShift);
    mix_out_im_q <= MixW'(round_im >>> MixShift);
  end

  // ===========================================================================
  // CIC integrators
  // ===========================================================================

  // The two channels of the lane alternate every cycle, so each stage keeps
  // its two sums in a loop of two registers. The newest sum is in slot 0 and
  // the other channel's sum, the one added to now, in slot 1. Stage k adds
  // the sum that stage k-1 made in the previous cycle. Integrators wrap
  // modulo 2^CicW by design.
  logic signed [    CicW-1:0] integ_re_q  [CicOrder] [2];
  logic signed [    CicW-1:0] integ_im_q  [CicOrder] [2];
  logic        [CicOrder-1:0] integ_sub_q;
  logic        [    TagW-1:0] integ_tag_q [CicOrder];

  for (genvar k = 0; k < CicOrder; k++) begin : g_integ
    logic signed [CicW-1:0] add_re;
    logic signed [CicW-1:0] add_im;

    if (k == 0) begin : g_first
      assign add_re = CicW'(mix_out_re_q);
      assign add_im = CicW'(mix_out_im_q);
    end else begin : g_next
      assign add_re = integ_re_q[k-1][0];
      assign add_im = integ_im_q[k-1][0];
    end

    always_ff @(posedge clk_i) begin
      integ_re_q[k][0] <= integ_re_q[k][1] + add_re;
      integ_im_q[k][0] <= integ_im_q[k][1] + add_im;
      integ_re_q[k][1] <= integ_re_q[k][0];
      integ_im_q[k][1] <= integ_im_q[k][0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_tag_q <= '{default: '0};
      integ_sub_q <= '0;
    end else begin
      integ_tag_q[0] <= mix_out_tag_q;
      for (int k = 1; k < CicOrder; k++) begin
        integ_tag_q[k] <= integ_tag_q[k-1];
      end
      integ_sub_q <= {integ_sub_q[CicOrder-2:0], mix_out_sub_q};
    end
  end

  assign out_sub_o = integ_sub_q[CicOrder-1];
  assign out_tag_o = integ_tag_q[CicOrder-1];
  assign out_re_o  = integ_re_q[CicOrder-1][0];
  assign out_im_o  = integ_im_q[CicOrder-1][0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_NEXT(a_load_spacing, load_i, !load_i)
  `TG_ASSERT_IMPL(a_sub_alternates, step0_q, !step1_q)
  `TG_ASSERT_IMPL(a_advance_in_step, advance_q[0], step0_q)
  `TG_ASSERT_KNOWN(a_sub_known, out_sub_o)

endmodule
