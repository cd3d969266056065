// -----------------------------------------------------------------------------
// tg_chan_comb.sv : time-shared CIC combs for four channels
// -----------------------------------------------------------------------------

module tg_chan_comb
  import tg_pkg::*;
#(
    parameter int unsigned Order = 4,
    parameter int unsigned InW   = 26,
    parameter int unsigned OutW  = 17,
    parameter int unsigned Shift = 8,
    parameter int unsigned TagW  = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    in_valid_i,
    input logic        [ChanW-1:0] in_chan_i,
    input logic        [ TagW-1:0] in_tag_i,
    input logic signed [  InW-1:0] in_re_i,
    input logic signed [  InW-1:0] in_im_i,

    output logic                    out_valid_o,
    output logic        [ChanW-1:0] out_chan_o,
    output logic        [ TagW-1:0] out_tag_o,
    output logic signed [ OutW-1:0] out_re_o,
    output logic signed [ OutW-1:0] out_im_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Comb stages
  // ===========================================================================

  // The channels arrive in a fixed round robin, one input every other
  // cycle, so each stage keeps its previous inputs in a line that shifts
  // every cycle and is two registers per channel long. Its last register
  // then holds the previous input of the arriving channel. The line has no
  // enable, because an enable toggling every cycle would drive every
  // register of every stage. Combs wrap modulo 2^InW like the integrators,
  // which keeps the result exact.
  localparam int unsigned NumPart = 2;  // re, im
  localparam int unsigned Spacing = 2;  // cycles from one input to the next
  localparam int unsigned LineLen = Spacing * NumChan;

  logic signed [  InW-1:0] stage_q       [Order] [NumPart];
  logic        [ChanW-1:0] stage_chan_q  [Order];
  logic        [ TagW-1:0] stage_tag_q   [Order];
  logic        [Order-1:0] stage_valid_q;
  logic signed [  InW-1:0] comb_in       [Order] [NumPart];

  for (genvar k = 0; k < Order; k++) begin : g_stage
    if (k == 0) begin : g_first
      assign comb_in[k][0] = in_re_i;
      assign comb_in[k][1] = in_im_i;
    end else begin : g_next
      assign comb_in[k] = stage_q[k-1];
    end

    for (genvar p = 0; p < NumPart; p++) begin : g_part
      logic signed [InW-1:0] delay_q[LineLen];

      always_ff @(posedge clk_i) begin
        delay_q[0]    <= comb_in[k][p];
        stage_q[k][p] <= comb_in[k][p] - delay_q[LineLen-1];
        for (int i = 1; i < LineLen; i++) begin
          delay_q[i] <= delay_q[i-1];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_chan_q  <= '{default: '0};
      stage_tag_q   <= '{default: '0};
      stage_valid_q <= '0;
    end else begin
      stage_chan_q[0] <= in_chan_i;
      stage_tag_q[0]  <= in_tag_i;
      for (int k = 1; k < Order; k++) begin
        stage_chan_q[k] <= stage_chan_q[k-1];
        stage_tag_q[k]  <= stage_tag_q[k-1];
      end
      stage_valid_q <= {stage_valid_q[Order-2:0], in_valid_i};
    end
  end

  // ===========================================================================
  // Gain removal
  // ===========================================================================

  logic signed [  InW-1:0] round_re;
  logic signed [  InW-1:0] round_im;
  logic signed [ OutW-1:0] out_re_q;
  logic signed [ OutW-1:0] out_im_q;
  logic        [ChanW-1:0] out_chan_q;
  logic        [ TagW-1:0] out_tag_q;
  logic                    out_valid_q;

  assign round_re = stage_q[Order-1][0] + InW'(1 << (Shift - 1));
  assign round_im = stage_q[Order-1][1] + InW'(1 << (Shift - 1));

  always_ff @(posedge clk_i) begin
    out_re_q <= OutW'(round_re >>> Shift);
    out_im_q <= OutW'(round_im >>> Shift);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_chan_q  <= '0;
      out_tag_q   <= '0;
      out_valid_q <= 1'b0;
    end else begin
      out_chan_q  <= stage_chan_q[Order-1];
      out_tag_q   <= stage_tag_q[Order-1];
      out_valid_q <= stage_valid_q[Order-1];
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

  logic             seen_q;
  logic [ChanW-1:0] last_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q      <= 1'b0;
      last_chan_q <= '0;
    end else if (in_valid_i) begin
      seen_q      <= 1'b1;
      last_chan_q <= in_chan_i;
    end
  end

`endif

  `TG_ASSERT_KNOWN(a_valid_known, out_valid_o)
  `TG_ASSERT_IMPL(a_chan_known, in_valid_i, !$isunknown(in_chan_i))
  `TG_ASSERT_NEXT(a_spacing, in_valid_i, !in_valid_i)
  `TG_ASSERT_NEXT(a_no_gap, !in_valid_i, in_valid_i)
  `TG_ASSERT_IMPL(a_round_robin, in_valid_i && seen_q, in_chan_i == last_chan_q + 1'b1)

endmodule
