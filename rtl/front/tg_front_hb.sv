// -----------------------------------------------------------------------------
// tg_front_hb.sv : fs/4 quadrature conversion and half-band decimator
// -----------------------------------------------------------------------------

module tg_front_hb
  import tg_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic signed [AdcW-1:0] sample_i,
    input  logic        [     1:0] phase_i,   // index mod 4 of sample_i
    input  logic                   valid_i,
    output bb_sample_t             bb_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int MixW = AdcW + 1;  // -x of -8192 needs one more bit
  localparam int PairW = MixW + 1;
  localparam int CoefW = 18;
  localparam int ProdW = PairW + CoefW;
  localparam int NumPair = 5;  // odd taps 1, 3, 5, 7, 9
  localparam int OddLen = 2 * NumPair;
  localparam int EvenLen = 7;  // centre sample delay, in even samples
  localparam int OutShift = 16;  // 2^18 coefficients, output gain 4

  localparam logic signed [CoefW-1:0] Coef[NumPair] = '{
      18'sd80345,
      -18'sd19678,
      18'sd6165,
      -18'sd1493,
      18'sd197
  };

  localparam logic signed [ProdW-1:0] Round = ProdW'(1) <<< (OutShift - 1);

  // ===========================================================================
  // Quadrature conversion
  // ===========================================================================

  // 1, -j, -1, j: negate at index 1 and 2 mod 4
  logic signed [MixW-1:0] mixed;
  logic                   odd_sample;

  assign mixed      = (phase_i[1] ^ phase_i[0]) ? -MixW'(sample_i) : MixW'(sample_i);
  assign odd_sample = phase_i[0];

  // ===========================================================================
  // Delay lines
  // ===========================================================================

  logic signed [MixW-1:0] odd_q [ OddLen];
  logic signed [MixW-1:0] even_q[EvenLen];

  always_ff @(posedge clk_i) begin
    if (odd_sample) begin
      odd_q[0] <= mixed;
      for (int j = 1; j < OddLen; j++) begin
        odd_q[j] <= odd_q[j-1];
      end
    end
    if (!odd_sample) begin
      even_q[0] <= mixed;
      for (int j = 1; j < EvenLen; j++) begin
        even_q[j] <= even_q[j-1];
      end
    end
  end

  // odd samples since reset, up to a full window
  localparam int CountW = $clog2(OddLen + 1);

  logic [CountW-1:0] odd_count_q;
  logic              window_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_count_q    <= '0;
      window_valid_q <= 1'b0;
    end else begin
      window_valid_q <= 1'b0;
      if (valid_i && odd_sample) begin
        if (odd_count_q != CountW'(OddLen)) begin
          odd_count_q <= odd_count_q + 1'b1;
        end
        window_valid_q <= odd_count_q >= CountW'(OddLen - 1);
      end
    end
  end

  // ===========================================================================
  // Odd-tap filter
  // ===========================================================================

  logic signed [ProdW-1:0] prod[NumPair];

  for (genvar i = 0; i < NumPair; i++) begin : g_tap
    logic signed [PairW-1:0] pair;

    assign pair = PairW'(odd_q[NumPair-1-i]) + PairW'(odd_q[NumPair+i]);

    tg_mul #(
        .AW    (PairW),
        .BW    (CoefW),
        .Stages(2)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  (pair),
        .b_i  (Coef[i]),
        .p_o  (prod[i])
    );
  end

  // adder tree, rounding constant in the spare input
  logic signed [ProdW-1:0] level1_q[3];
  logic signed [ProdW-1:0] level2_q[2];

  always_ff @(posedge clk_i) begin
    level1_q[0] <= prod[0] + prod[1];
    level1_q[1] <= prod[2] + prod[3];
    level1_q[2] <= prod[4] + Round;
    level2_q[0] <= level1_q[0] + level1_q[1];
    level2_q[1] <= level1_q[2];
  end

  // verilator lint_off UNUSEDSIGNAL
  // the fraction bits only round, and the top bits are sign copies
  logic signed [ProdW-1:0] q_sum;
  // verilator lint_on UNUSEDSIGNAL

  assign q_sum = level2_q[0] + level2_q[1];

  // ===========================================================================
  // Output
  // ===========================================================================

  // window valid, multiplier in, multiplier out, level 1, level 2
  localparam int PipeLen = 4;

  logic [PipeLen-1:0] pipe_valid_q;
  logic               out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      out_valid_q  <= 1'b0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PipeLen-2:0], window_valid_q};
      out_valid_q  <= pipe_valid_q[PipeLen-1];
    end
  end

  logic signed [BbW-1:0] re_q;
  logic signed [BbW-1:0] im_q;

  always_ff @(posedge clk_i) begin
    if (pipe_valid_q[PipeLen-1]) begin
      re_q <= {even_q[EvenLen-1], 1'b0};
      im_q <= q_sum[OutShift+:BbW];
    end
  end

  assign bb_o.valid = out_valid_q;
  assign bb_o.re    = re_q;
  assign bb_o.im    = im_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // odd taps sum to a quarter of 2^18, so I and Q share one DC gain
  `TG_ASSERT_INIT(a_widths, MixW + 1 == BbW)
  `TG_ASSERT_INIT(a_dc_gain, Coef[0] + Coef[1] + Coef[2] + Coef[3] + Coef[4] == 65536)

  `TG_ASSERT_KNOWN(a_valid_known, bb_o.valid)
  `TG_ASSERT_NEXT(a_valid_alternates, bb_o.valid, !bb_o.valid)
  `TG_ASSERT_IMPL(a_out_known, bb_o.valid, !$isunknown({bb_o.re, bb_o.im}))
  `TG_ASSERT_IMPL(a_q_in_range, pipe_valid_q[PipeLen-1],
                  q_sum[ProdW-1:OutShift+BbW-1] == '0 || q_sum[ProdW-1:OutShift+BbW-1] == '1)

endmodule
