// -----------------------------------------------------------------------------
// tg_chan_dec2_mac.sv : pre-add, products, sums and rounding of a FIR
// -----------------------------------------------------------------------------

module tg_chan_dec2_mac
  import tg_pkg::*;
  import tg_chan_coef_pkg::*;
#(
    parameter int unsigned NumMul  = 1,
    parameter int unsigned InW     = 16,
    parameter int unsigned OutW    = 16,
    parameter int unsigned TagW    = 1,
    parameter int unsigned Terms   = 6,
    parameter int unsigned NumPart = 2,
    parameter int unsigned NumHalf = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic signed [  InW-1:0] op_a_i     [NumMul][NumPart][NumHalf],
    input logic signed [  InW-1:0] op_b_i     [NumMul][NumPart][NumHalf],
    input logic signed [CoefW-1:0] coef_i     [NumMul][NumPart],
    input logic                    sel_valid_i,
    input logic                    sel_first_i,
    input logic                    sel_last_i,
    input logic        [ChanW-1:0] sel_chan_i,
    input logic        [ TagW-1:0] sel_tag_i,

    output logic                    out_valid_o,
    output logic        [ChanW-1:0] out_chan_o,
    output logic        [ TagW-1:0] out_tag_o,
    output logic signed [ OutW-1:0] out_re_o,
    output logic signed [ OutW-1:0] out_im_o
);

  `include "tg_assert.svh"

  localparam int unsigned PreW = InW + 1;
  localparam int unsigned ProdW = PreW + CoefW;
  localparam int unsigned AccW = ProdW + $clog2(Terms) + 1;
  localparam int unsigned MulStages = 2;

  // ===========================================================================
  // Pre-add and multipliers
  // ===========================================================================

  // The pre-add sits in front of the multiplier's operand register. Each
  // product comes as two half products, which are added in the next stage,
  // because a full 18 x 18 product does not fit one cycle at the slow
  // corner. Every half product has its own operand copy and pre-add.
  localparam int unsigned LoW = CoefW / 2;
  localparam int unsigned HiW = CoefW - LoW;
  localparam int unsigned LoProdW = PreW + LoW + 1;
  localparam int unsigned HiProdW = PreW + HiW;

  logic signed [ProdW-1:0] prod_q[NumMul][NumPart];

  for (genvar j = 0; j < NumMul; j++) begin : g_mul
    for (genvar p = 0; p < NumPart; p++) begin : g_part
      logic signed [   PreW-1:0] pre     [NumHalf];
      logic signed [LoProdW-1:0] prod_lo;
      logic signed [HiProdW-1:0] prod_hi;

      for (genvar h = 0; h < NumHalf; h++) begin : g_pre
        assign pre[h] = PreW'(op_a_i[j][p][h]) + PreW'(op_b_i[j][p][h]);
      end

      tg_chan_mul2 #(
          .AW(PreW),
          .BW(CoefW)
      ) u_mul (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_lo_i(pre[0]),
          .a_hi_i(pre[1]),
          .b_i   (coef_i[j][p]),
          .lo_o  (prod_lo),
          .hi_o  (prod_hi)
      );

      always_ff @(posedge clk_i) begin
        prod_q[j][p] <= (ProdW'(prod_hi) <<< LoW) + ProdW'(prod_lo);
      end
    end
  end

  logic [MulStages-1:0] mul_valid_q;
  logic [MulStages-1:0] mul_first_q;
  logic [MulStages-1:0] mul_last_q;
  logic [    ChanW-1:0] mul_chan_q  [MulStages];
  logic [     TagW-1:0] mul_tag_q   [MulStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= '0;
      mul_first_q <= '0;
      mul_last_q  <= '0;
      mul_chan_q  <= '{default: '0};
      mul_tag_q   <= '{default: '0};
    end else begin
      mul_valid_q   <= {mul_valid_q[MulStages-2:0], sel_valid_i};
      mul_first_q   <= {mul_first_q[MulStages-2:0], sel_first_i};
      mul_last_q    <= {mul_last_q[MulStages-2:0], sel_last_i};
      mul_chan_q[0] <= sel_chan_i;
      mul_tag_q[0]  <= sel_tag_i;
      for (int i = 1; i < MulStages; i++) begin
        mul_chan_q[i] <= mul_chan_q[i-1];
        mul_tag_q[i]  <= mul_tag_q[i-1];
      end
    end
  end

  // ===========================================================================
  // Accumulate
  // ===========================================================================

  // Every multiplier has its own accumulator. The first one starts from the
  // rounding constant, so the output stage adds the accumulators alone. An
  // accumulator runs on between outputs, because only its value after the
  // last term is used. The first-term flag is copied for every 12 bits.
  localparam logic signed [AccW-1:0] Half = AccW'(1) <<< (CoefFrac - 1);
  localparam int unsigned FirstBits = 12;  // loads of one first-term flag
  localparam int unsigned FirstCopies = (AccW + FirstBits - 1) / FirstBits;

  logic signed [ AccW-1:0] acc_q        [NumMul][NumPart];
  logic                    prod_valid_q;
  logic                    prod_last_q;
  logic        [ChanW-1:0] prod_chan_q;
  logic        [ TagW-1:0] prod_tag_q;
  logic                    acc_done_q;
  logic        [ChanW-1:0] acc_chan_q;
  logic        [ TagW-1:0] acc_tag_q;

  for (genvar j = 0; j < NumMul; j++) begin : g_acc
    localparam logic signed [AccW-1:0] Init = (j == 0) ? Half : '0;

    for (genvar p = 0; p < NumPart; p++) begin : g_part
      logic        [FirstCopies-1:0] first;
      logic signed [       AccW-1:0] base;

      // one register per copy, so that synthesis keeps them apart
      for (genvar f = 0; f < FirstCopies; f++) begin : g_first
        logic first_q;

        (* keep *)
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            first_q <= 1'b0;
          end else begin
            first_q <= mul_first_q[MulStages-1];
          end
        end

        assign first[f] = first_q;
      end

      always_comb begin
        for (int b = 0; b < AccW; b++) begin
          base[b] = first[b/FirstBits] ? Init[b] : acc_q[j][p][b];
        end
      end

      always_ff @(posedge clk_i) begin
        acc_q[j][p] <= base + AccW'(prod_q[j][p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
      prod_last_q  <= 1'b0;
      prod_chan_q  <= '0;
      prod_tag_q   <= '0;
      acc_done_q   <= 1'b0;
      acc_chan_q   <= '0;
      acc_tag_q    <= '0;
    end else begin
      prod_valid_q <= mul_valid_q[MulStages-1];
      prod_last_q  <= mul_last_q[MulStages-1];
      prod_chan_q  <= mul_chan_q[MulStages-1];
      prod_tag_q   <= mul_tag_q[MulStages-1];
      acc_done_q   <= prod_valid_q && prod_last_q;
      acc_chan_q   <= prod_chan_q;
      acc_tag_q    <= prod_tag_q;
    end
  end

  // ===========================================================================
  // Round and saturate
  // ===========================================================================

  // Saturation reads the bits above the output sign, so the stage holds the
  // adder of the accumulators alone.
  localparam int unsigned ScaledW = AccW - CoefFrac;
  localparam logic signed [OutW-1:0] OutMax = {1'b0, {(OutW - 1) {1'b1}}};
  localparam logic signed [OutW-1:0] OutMin = {1'b1, {(OutW - 1) {1'b0}}};

  logic signed [   AccW-1:0] total       [NumPart];
  logic signed [ScaledW-1:0] scaled      [NumPart];
  logic signed [   OutW-1:0] out_q       [NumPart];
  logic        [  ChanW-1:0] out_chan_q;
  logic        [   TagW-1:0] out_tag_q;
  logic                      out_valid_q;

  always_comb begin
    for (int p = 0; p < NumPart; p++) begin
      total[p] = '0;
      for (int j = 0; j < NumMul; j++) begin
        total[p] = total[p] + acc_q[j][p];
      end
    end
  end

  for (genvar p = 0; p < NumPart; p++) begin : g_round
    logic overflow;

    assign scaled[p] = total[p][AccW-1:CoefFrac];
    assign overflow  = (scaled[p][ScaledW-1:OutW-1] != {(ScaledW - OutW + 1) {1'b0}})
                    && (scaled[p][ScaledW-1:OutW-1] != {(ScaledW - OutW + 1) {1'b1}});

    always_ff @(posedge clk_i) begin
      if (acc_done_q) begin
        if (overflow) begin
          out_q[p] <= scaled[p][ScaledW-1] ? OutMin : OutMax;
        end else begin
          out_q[p] <= scaled[p][OutW-1:0];
        end
      end
    end

    // verilator lint_off UNUSEDSIGNAL
    // fraction bits below the output LSB
    logic unused_fraction;
    assign unused_fraction = ^total[p][CoefFrac-1:0];
    // verilator lint_on UNUSEDSIGNAL
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_chan_q  <= '0;
      out_tag_q   <= '0;
    end else begin
      out_valid_q <= acc_done_q;
      if (acc_done_q) begin
        out_chan_q <= acc_chan_q;
        out_tag_q  <= acc_tag_q;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_chan_o  = out_chan_q;
  assign out_tag_o   = out_tag_q;
  assign out_re_o    = out_q[0];
  assign out_im_o    = out_q[1];


  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_INIT(a_two_parts, NumPart == 2)
  `TG_ASSERT_INIT(a_two_halves, NumHalf == 2)
  `TG_ASSERT_IMPL(a_last_valid, sel_last_i, sel_valid_i)
  `TG_ASSERT_KNOWN(a_out_valid_known, out_valid_o)

endmodule
