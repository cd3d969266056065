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
  localparam int unsigned Slots = NumChan * Cycles;
  localparam int unsigned NumPart = 2;  // re, im
  localparam int unsigned NumHalf = 2;  // low and high half products

  // ===========================================================================
  // Sample lines
  // ===========================================================================

  // An odd sample waits in its channel's pending register. The even sample
  // that completes an output shifts both in at once, so a channel's line is
  // stable for a whole output period. Term t of a channel adds the sample
  // pair (pair_a, pair_b), and the last term is the centre tap alone.
  logic        [NumChan-1:0] pend_we;
  logic        [NumChan-1:0] shift_we;
  logic signed [    InW-1:0] pair_a_re[NumChan][Terms];
  logic signed [    InW-1:0] pair_a_im[NumChan][Terms];
  logic signed [    InW-1:0] pair_b_re[NumChan][Terms];
  logic signed [    InW-1:0] pair_b_im[NumChan][Terms];

  for (genvar c = 0; c < NumChan; c++) begin : g_line
    logic signed [InW-1:0] line_re_q [LineLen];
    logic signed [InW-1:0] line_im_q [LineLen];
    logic signed [InW-1:0] pend_re_q;
    logic signed [InW-1:0] pend_im_q;

    assign pend_we[c]  = in_valid_i && !in_even_i && (in_chan_i == ChanW'(c));
    assign shift_we[c] = in_valid_i && in_even_i && (in_chan_i == ChanW'(c));

    always_ff @(posedge clk_i) begin
      if (pend_we[c]) begin
        pend_re_q <= in_re_i;
        pend_im_q <= in_im_i;
      end
    end

    for (genvar t = 0; t < Terms - 1; t++) begin : g_pair
      assign pair_a_re[c][t] = line_re_q[t];
      assign pair_a_im[c][t] = line_im_q[t];
      assign pair_b_re[c][t] = line_re_q[LineLen-1-t];
      assign pair_b_im[c][t] = line_im_q[LineLen-1-t];
    end

    assign pair_b_re[c][Terms-1] = '0;
    assign pair_b_im[c][Terms-1] = '0;

    if (HalfBand) begin : g_half_band
      // even samples in the line, odd samples in a line of their own
      logic signed [InW-1:0] odd_re_q[OddLen];
      logic signed [InW-1:0] odd_im_q[OddLen];

      always_ff @(posedge clk_i) begin
        if (shift_we[c]) begin
          line_re_q[0] <= in_re_i;
          line_im_q[0] <= in_im_i;
          odd_re_q[0]  <= pend_re_q;
          odd_im_q[0]  <= pend_im_q;
          for (int i = 1; i < OddLen; i++) begin
            odd_re_q[i] <= odd_re_q[i-1];
            odd_im_q[i] <= odd_im_q[i-1];
          end
          for (int i = 1; i < LineLen; i++) begin
            line_re_q[i] <= line_re_q[i-1];
            line_im_q[i] <= line_im_q[i-1];
          end
        end
      end

      assign pair_a_re[c][Terms-1] = odd_re_q[OddLen-1];
      assign pair_a_im[c][Terms-1] = odd_im_q[OddLen-1];
    end else begin : g_full
      always_ff @(posedge clk_i) begin
        if (shift_we[c]) begin
          line_re_q[0] <= in_re_i;
          line_im_q[0] <= in_im_i;
          line_re_q[1] <= pend_re_q;
          line_im_q[1] <= pend_im_q;
          for (int i = 2; i < LineLen; i++) begin
            line_re_q[i] <= line_re_q[i-2];
            line_im_q[i] <= line_im_q[i-2];
          end
        end
      end

      assign pair_a_re[c][Terms-1] = line_re_q[Terms-1];
      assign pair_a_im[c][Terms-1] = line_im_q[Terms-1];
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
  logic [NumChan-1:0] primed;
  logic [   TagW-1:0] tag        [NumChan];
  logic               shift_even;
  logic               start_same;
  logic               take;

  assign last_term  = (count_q == CountW'(Cycles - 1));
  assign shift_even = in_valid_i && in_even_i;
  assign start_same = start_i && shift_even && (start_chan_i == in_chan_i);
  assign take       = start_i && (primed[start_chan_i] || start_same);

  for (genvar c = 0; c < NumChan; c++) begin : g_chan_state
    logic            primed_q;
    logic [TagW-1:0] tag_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        primed_q <= 1'b0;
        tag_q    <= '0;
      end else if (shift_we[c]) begin
        primed_q <= 1'b1;
        tag_q    <= in_tag_i;
      end
    end

    assign primed[c] = primed_q;
    assign tag[c]    = tag_q;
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

  // Slot c * Cycles + k is channel c in its cycle k. Every multiplier input
  // keeps its own copy of the one-hot slot register, so a select bit drives
  // one operand of one part only. The keep attribute stops synthesis from
  // merging the copies back into one high-fanout register.
  logic signed [  InW-1:0] op_a_q   [NumMul] [NumPart] [NumHalf];
  logic signed [  InW-1:0] op_b_q   [NumMul] [NumPart] [NumHalf];
  logic signed [CoefW-1:0] coef     [NumMul] [NumPart];
  logic signed [CoefW-1:0] coef_next[NumMul];

  for (genvar j = 0; j < NumMul; j++) begin : g_select
    always_comb begin
      coef_next[j] = '0;
      for (int k = 0; k < Cycles; k++) begin
        if ((k * NumMul + j < Terms) && (count_q == CountW'(k))) begin
          coef_next[j] = Coef[k*NumMul+j];
        end
      end
    end

    for (genvar p = 0; p < NumPart; p++) begin : g_part
      logic        [Slots-1:0] slot_a_q;
      logic        [Slots-1:0] slot_b_q;
      logic signed [  InW-1:0] pick_a;
      logic signed [  InW-1:0] pick_b;

      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          slot_a_q <= '0;
        end else begin
          for (int c = 0; c < NumChan; c++) begin
            slot_a_q[c*Cycles] <= take && (start_chan_i == ChanW'(c));
            for (int k = 1; k < Cycles; k++) begin
              slot_a_q[c*Cycles+k] <= slot_a_q[c*Cycles+k-1];
            end
          end
        end
      end

      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          slot_b_q <= '0;
        end else begin
          for (int c = 0; c < NumChan; c++) begin
            slot_b_q[c*Cycles] <= take && (start_chan_i == ChanW'(c));
            for (int k = 1; k < Cycles; k++) begin
              slot_b_q[c*Cycles+k] <= slot_b_q[c*Cycles+k-1];
            end
          end
        end
      end

      always_comb begin
        pick_a = '0;
        pick_b = '0;
        for (int c = 0; c < NumChan; c++) begin
          for (int k = 0; k < Cycles; k++) begin
            if (k * NumMul + j < Terms) begin
              if (p == 0) begin
                pick_a = pick_a | (pair_a_re[c][k*NumMul+j] & {InW{slot_a_q[c*Cycles+k]}});
                pick_b = pick_b | (pair_b_re[c][k*NumMul+j] & {InW{slot_b_q[c*Cycles+k]}});
              end else begin
                pick_a = pick_a | (pair_a_im[c][k*NumMul+j] & {InW{slot_a_q[c*Cycles+k]}});
                pick_b = pick_b | (pair_b_im[c][k*NumMul+j] & {InW{slot_b_q[c*Cycles+k]}});
              end
            end
          end
        end
      end

      // One operand copy per half product, each a register of its own,
      // because synthesis merges the elements of one array even under the
      // keep attribute.
      for (genvar h = 0; h < NumHalf; h++) begin : g_half
        logic signed [InW-1:0] copy_a_q;
        logic signed [InW-1:0] copy_b_q;

        (* keep *)
        always_ff @(posedge clk_i) begin
          copy_a_q <= pick_a;
          copy_b_q <= pick_b;
        end

        assign op_a_q[j][p][h] = copy_a_q;
        assign op_b_q[j][p][h] = copy_b_q;
      end

      logic signed [CoefW-1:0] coef_q;

      (* keep *)
      always_ff @(posedge clk_i) begin
        coef_q <= coef_next[j];
      end

      assign coef[j][p] = coef_q;
    end
  end

  logic             sel_valid_q;
  logic             sel_first_q;
  logic             sel_last_q;
  logic [ChanW-1:0] sel_chan_q;
  logic [ TagW-1:0] sel_tag_q;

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
      sel_tag_q   <= tag[chan_q];
    end
  end

  // ===========================================================================
  // Pre-add, products, sums and rounding
  // ===========================================================================

  tg_chan_dec2_mac #(
      .NumMul (NumMul),
      .InW    (InW),
      .OutW   (OutW),
      .TagW   (TagW),
      .Terms  (Terms),
      .NumPart(NumPart),
      .NumHalf(NumHalf)
  ) u_mac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .op_a_i     (op_a_q),
      .op_b_i     (op_b_q),
      .coef_i     (coef),
      .sel_valid_i(sel_valid_q),
      .sel_first_i(sel_first_q),
      .sel_last_i (sel_last_q),
      .sel_chan_i (sel_chan_q),
      .sel_tag_i  (sel_tag_q),
      .out_valid_o(out_valid_o),
      .out_chan_o (out_chan_o),
      .out_tag_o  (out_tag_o),
      .out_re_o   (out_re_o),
      .out_im_o   (out_im_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // A line is fresh from its even shift until a start takes it. A start in
  // the cycle of the shift takes the new line.
  logic [NumChan-1:0] fresh;

  for (genvar c = 0; c < NumChan; c++) begin : g_fresh
    logic fresh_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fresh_q <= 1'b0;
      end else if (shift_we[c] && !start_same) begin
        fresh_q <= 1'b1;
      end else if (take && (start_chan_i == ChanW'(c))) begin
        fresh_q <= 1'b0;
      end
    end

    assign fresh[c] = fresh_q;
  end

`endif

  `TG_ASSERT_INIT(a_terms_match, NumTerms == Terms)
  `TG_ASSERT_INIT(a_half_band_length, !HalfBand || (NumTaps % 4 == 3))
  `TG_ASSERT_INIT(a_odd_length, NumTaps % 2 == 1)
  `TG_ASSERT_IMPL(a_start_when_free, start_i, !run_q || last_term)
  `TG_ASSERT_IMPL(a_line_fresh, take, fresh[start_chan_i] || start_same)
  `TG_ASSERT_IMPL(a_line_used, shift_even, !fresh[in_chan_i])
  `TG_ASSERT_IMPL(a_line_stable, run_q && !last_term && in_valid_i && in_even_i,
                  in_chan_i != chan_q)
  `TG_ASSERT_ONEHOT0(a_one_slot, g_select[0].g_part[0].slot_a_q)
  `TG_ASSERT_KNOWN(a_valid_known, out_valid_o)

endmodule
