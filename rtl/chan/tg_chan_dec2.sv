// -----------------------------------------------------------------------------
// tg_chan_dec2.sv : time-shared symmetric FIR decimating by two
// -----------------------------------------------------------------------------

module tg_chan_dec2
  import tg_pkg::*;
  import tg_chan_coef_pkg::*;
#(
    parameter int unsigned             NumTaps            = 11,
    parameter bit                      HalfBand           = 1'b0,
    parameter int unsigned             NumMul             = 1,
    parameter int unsigned             InW                = 16,
    parameter int unsigned             OutW               = 16,
    parameter int unsigned             TagW               = 1,
    parameter int unsigned             NumTerms           = 6,
    parameter logic signed [CoefW-1:0] Coef    [NumTerms] = '{default: '0}
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    in_valid_i,
    input logic        [ChanW-1:0] in_chan_i,
    input logic                    in_even_i,
    input logic        [ TagW-1:0] in_tag_i,
    input logic signed [  InW-1:0] in_re_i,
    input logic signed [  InW-1:0] in_im_i,

    input logic             start_i,
    input logic [ChanW-1:0] start_chan_i,

    output logic                    out_valid_o,
    output logic        [ChanW-1:0] out_chan_o,
    output logic        [ TagW-1:0] out_tag_o,
    output logic signed [ OutW-1:0] out_re_o,
    output logic signed [ OutW-1:0] out_im_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Quarter = (NumTaps + 1) / 4;
  localparam int unsigned Terms = HalfBand ? Quarter + 1 : NumTaps / 2 + 1;
  localparam int unsigned LineLen = HalfBand ? 2 * Quarter : NumTaps;
  localparam int unsigned OddLen = HalfBand ? Quarter : 1;
  localparam int unsigned Cycles = (Terms + NumMul - 1) / NumMul;
  localparam int unsigned CountW = Cycles > 1 ? $clog2(Cycles) : 1;
  localparam int unsigned PreW = InW + 1;
  localparam int unsigned ProdW = PreW + CoefW;
  localparam int unsigned AccW = ProdW + $clog2(Terms) + 1;
  localparam int unsigned MulStages = 2;

  // ===========================================================================
  // Sample lines
  // ===========================================================================

  // An odd sample waits in its channel's pending register. The even sample
  // that completes an output shifts both in at once, so a channel's line is
  // stable for a whole output period.
  logic signed [ InW-1:0] line_re_q[NumChan] [LineLen];
  logic signed [ InW-1:0] line_im_q[NumChan] [LineLen];
  logic signed [ InW-1:0] odd_re_q [NumChan] [ OddLen];
  logic signed [ InW-1:0] odd_im_q [NumChan] [ OddLen];
  logic signed [ InW-1:0] pend_re_q[NumChan];
  logic signed [ InW-1:0] pend_im_q[NumChan];
  logic        [TagW-1:0] tag_q    [NumChan];

  always_ff @(posedge clk_i) begin
    if (in_valid_i && !in_even_i) begin
      pend_re_q[in_chan_i] <= in_re_i;
      pend_im_q[in_chan_i] <= in_im_i;
    end

    if (in_valid_i && in_even_i) begin
      line_re_q[in_chan_i][0] <= in_re_i;
      line_im_q[in_chan_i][0] <= in_im_i;
      if (HalfBand) begin
        odd_re_q[in_chan_i][0] <= pend_re_q[in_chan_i];
        odd_im_q[in_chan_i][0] <= pend_im_q[in_chan_i];
        for (int i = 1; i < OddLen; i++) begin
          odd_re_q[in_chan_i][i] <= odd_re_q[in_chan_i][i-1];
          odd_im_q[in_chan_i][i] <= odd_im_q[in_chan_i][i-1];
        end
        for (int i = 1; i < LineLen; i++) begin
          line_re_q[in_chan_i][i] <= line_re_q[in_chan_i][i-1];
          line_im_q[in_chan_i][i] <= line_im_q[in_chan_i][i-1];
        end
      end else begin
        line_re_q[in_chan_i][1] <= pend_re_q[in_chan_i];
        line_im_q[in_chan_i][1] <= pend_im_q[in_chan_i];
        for (int i = 2; i < LineLen; i++) begin
          line_re_q[in_chan_i][i] <= line_re_q[in_chan_i][i-2];
          line_im_q[in_chan_i][i] <= line_im_q[in_chan_i][i-2];
        end
      end
    end
  end

  // ===========================================================================
  // Terms
  // ===========================================================================

  // term t pairs the taps t and NumTaps-1-t, the last term is the centre
  logic signed [PreW-1:0] term_re[NumChan][Terms];
  logic signed [PreW-1:0] term_im[NumChan][Terms];

  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    for (genvar t = 0; t < Terms; t++) begin : g_term
      if (t == Terms - 1) begin : g_centre
        if (HalfBand) begin : g_odd
          assign term_re[c][t] = PreW'(odd_re_q[c][OddLen-1]);
          assign term_im[c][t] = PreW'(odd_im_q[c][OddLen-1]);
        end else begin : g_mid
          assign term_re[c][t] = PreW'(line_re_q[c][t]);
          assign term_im[c][t] = PreW'(line_im_q[c][t]);
        end
      end else begin : g_pair
        assign term_re[c][t] = PreW'(line_re_q[c][t]) + PreW'(line_re_q[c][LineLen-1-t]);
        assign term_im[c][t] = PreW'(line_im_q[c][t]) + PreW'(line_im_q[c][LineLen-1-t]);
      end
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  // A start is taken only once its channel has received an even sample, so
  // no output is made from a line that was never written.
  logic               run_q;
  logic [ CountW-1:0] count_q;
  logic [  ChanW-1:0] chan_q;
  logic               last_term;
  logic [NumChan-1:0] primed_q;
  logic               shift_even;
  logic               start_same;
  logic               take;

  assign last_term  = (count_q == CountW'(Cycles - 1));
  assign shift_even = in_valid_i && in_even_i;
  assign start_same = start_i && shift_even && (start_chan_i == in_chan_i);
  assign take       = start_i && (primed_q[start_chan_i] || start_same);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q <= '0;
      tag_q    <= '{default: '0};
    end else if (shift_even) begin
      primed_q[in_chan_i] <= 1'b1;
      tag_q[in_chan_i]    <= in_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      count_q <= '0;
      chan_q  <= '0;
    end else if (take) begin
      run_q   <= 1'b1;
      count_q <= '0;
      chan_q  <= start_chan_i;
    end else if (run_q) begin
      run_q   <= !last_term;
      count_q <= count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Operand select
  // ===========================================================================

  logic signed [ PreW-1:0] pre_re_q    [NumMul];
  logic signed [ PreW-1:0] pre_im_q    [NumMul];
  logic signed [CoefW-1:0] coef_q      [NumMul];
  logic                    sel_valid_q;
  logic                    sel_first_q;
  logic                    sel_last_q;
  logic        [ChanW-1:0] sel_chan_q;
  logic        [ TagW-1:0] sel_tag_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumMul; j++) begin
      if ((int'(count_q) * NumMul + j) < Terms) begin
        pre_re_q[j] <= term_re[chan_q][int'(count_q)*NumMul+j];
        pre_im_q[j] <= term_im[chan_q][int'(count_q)*NumMul+j];
        coef_q[j]   <= Coef[int'(count_q)*NumMul+j];
      end else begin
        pre_re_q[j] <= '0;
        pre_im_q[j] <= '0;
        coef_q[j]   <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_first_q <= 1'b0;
      sel_last_q  <= 1'b0;
      sel_chan_q  <= '0;
      sel_tag_q   <= '0;
    end else begin
      sel_valid_q <= run_q;
      sel_first_q <= (count_q == '0);
      sel_last_q  <= last_term;
      sel_chan_q  <= chan_q;
      sel_tag_q   <= tag_q[chan_q];
    end
  end

  // ===========================================================================
  // Multipliers
  // ===========================================================================

  logic signed [ProdW-1:0] prod_re[NumMul];
  logic signed [ProdW-1:0] prod_im[NumMul];

  for (genvar j = 0; j < NumMul; j++) begin : g_mul
    tg_mul #(
        .AW    (PreW),
        .BW    (CoefW),
        .Stages(MulStages)
    ) u_mul_re (
        .clk_i(clk_i),
        .a_i  (pre_re_q[j]),
        .b_i  (coef_q[j]),
        .p_o  (prod_re[j])
    );

    tg_mul #(
        .AW    (PreW),
        .BW    (CoefW),
        .Stages(MulStages)
    ) u_mul_im (
        .clk_i(clk_i),
        .a_i  (pre_im_q[j]),
        .b_i  (coef_q[j]),
        .p_o  (prod_im[j])
    );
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
      mul_valid_q   <= {mul_valid_q[MulStages-2:0], sel_valid_q};
      mul_first_q   <= {mul_first_q[MulStages-2:0], sel_first_q};
      mul_last_q    <= {mul_last_q[MulStages-2:0], sel_last_q};
      mul_chan_q[0] <= sel_chan_q;
      mul_tag_q[0]  <= sel_tag_q;
      for (int i = 1; i < MulStages; i++) begin
        mul_chan_q[i] <= mul_chan_q[i-1];
        mul_tag_q[i]  <= mul_tag_q[i-1];
      end
    end
  end

  // ===========================================================================
  // Accumulate
  // ===========================================================================

  logic signed [ AccW-1:0] sum_re;
  logic signed [ AccW-1:0] sum_im;
  logic signed [ AccW-1:0] sum_re_q;
  logic signed [ AccW-1:0] sum_im_q;
  logic                    sum_valid_q;
  logic                    sum_first_q;
  logic                    sum_last_q;
  logic        [ChanW-1:0] sum_chan_q;
  logic        [ TagW-1:0] sum_tag_q;
  logic signed [ AccW-1:0] acc_re_q;
  logic signed [ AccW-1:0] acc_im_q;
  logic                    acc_done_q;
  logic        [ChanW-1:0] acc_chan_q;
  logic        [ TagW-1:0] acc_tag_q;

  always_comb begin
    sum_re = '0;
    sum_im = '0;
    for (int j = 0; j < NumMul; j++) begin
      sum_re = sum_re + AccW'(prod_re[j]);
      sum_im = sum_im + AccW'(prod_im[j]);
    end
  end

  always_ff @(posedge clk_i) begin
    sum_re_q <= sum_re;
    sum_im_q <= sum_im;

    if (sum_valid_q) begin
      acc_re_q <= sum_first_q ? sum_re_q : acc_re_q + sum_re_q;
      acc_im_q <= sum_first_q ? sum_im_q : acc_im_q + sum_im_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_first_q <= 1'b0;
      sum_last_q  <= 1'b0;
      sum_chan_q  <= '0;
      sum_tag_q   <= '0;
      acc_done_q  <= 1'b0;
      acc_chan_q  <= '0;
      acc_tag_q   <= '0;
    end else begin
      sum_valid_q <= mul_valid_q[MulStages-1];
      sum_first_q <= mul_first_q[MulStages-1];
      sum_last_q  <= mul_last_q[MulStages-1];
      sum_chan_q  <= mul_chan_q[MulStages-1];
      sum_tag_q   <= mul_tag_q[MulStages-1];
      acc_done_q  <= sum_valid_q && sum_last_q;
      acc_chan_q  <= sum_chan_q;
      acc_tag_q   <= sum_tag_q;
    end
  end

  // ===========================================================================
  // Round and saturate
  // ===========================================================================

  localparam logic signed [AccW-1:0] Half = AccW'(1) <<< (CoefFrac - 1);
  localparam logic signed [AccW-1:0] OutMax = AccW'((1 << (OutW - 1)) - 1);
  localparam logic signed [AccW-1:0] OutMin = -AccW'(1 << (OutW - 1));

  logic signed [ AccW-1:0] scaled_re;
  logic signed [ AccW-1:0] scaled_im;
  logic signed [ OutW-1:0] out_re_q;
  logic signed [ OutW-1:0] out_im_q;
  logic        [ChanW-1:0] out_chan_q;
  logic        [ TagW-1:0] out_tag_q;
  logic                    out_valid_q;

  assign scaled_re = (acc_re_q + Half) >>> CoefFrac;
  assign scaled_im = (acc_im_q + Half) >>> CoefFrac;

  always_ff @(posedge clk_i) begin
    if (acc_done_q) begin
      if (scaled_re > OutMax) begin
        out_re_q <= OutMax[OutW-1:0];
      end else if (scaled_re < OutMin) begin
        out_re_q <= OutMin[OutW-1:0];
      end else begin
        out_re_q <= scaled_re[OutW-1:0];
      end

      if (scaled_im > OutMax) begin
        out_im_q <= OutMax[OutW-1:0];
      end else if (scaled_im < OutMin) begin
        out_im_q <= OutMin[OutW-1:0];
      end else begin
        out_im_q <= scaled_im[OutW-1:0];
      end
    end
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
  assign out_re_o    = out_re_q;
  assign out_im_o    = out_im_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // A line is fresh from its even shift until a start takes it. A start in
  // the cycle of the shift takes the new line.
  logic [NumChan-1:0] fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else begin
      if (take) begin
        fresh_q[start_chan_i] <= 1'b0;
      end
      if (shift_even && !start_same) begin
        fresh_q[in_chan_i] <= 1'b1;
      end
    end
  end

`endif

  `TG_ASSERT_INIT(a_terms_match, NumTerms == Terms)
  `TG_ASSERT_INIT(a_half_band_length, !HalfBand || (NumTaps % 4 == 3))
  `TG_ASSERT_INIT(a_odd_length, NumTaps % 2 == 1)
  `TG_ASSERT_IMPL(a_start_when_free, start_i, !run_q || last_term)
  `TG_ASSERT_IMPL(a_line_fresh, take, fresh_q[start_chan_i] || start_same)
  `TG_ASSERT_IMPL(a_line_used, shift_even, !fresh_q[in_chan_i])
  `TG_ASSERT_IMPL(a_line_stable, run_q && !last_term && in_valid_i && in_even_i,
                  in_chan_i != chan_q)
  `TG_ASSERT_KNOWN(a_valid_known, out_valid_o)

endmodule
