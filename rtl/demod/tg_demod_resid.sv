// -----------------------------------------------------------------------------
// tg_demod_resid.sv : narrowband residual-phase loop per channel
// -----------------------------------------------------------------------------

module tg_demod_resid
  import tg_pkg::*;
  import tg_math_pkg::*;
#(
    parameter int unsigned PhaseW = 40
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        [NumChan-1:0] active_i,
    input logic                      valid_i,
    input logic        [  ChanW-1:0] chan_i,
    input logic        [NumChan-1:0] sel_i,
    input logic signed [    PmW-1:0] re_i,
    input logic signed [    PmW-1:0] im_i,

    output logic [NumChan-1:0][PhaseW-1:0] phase_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned BlockLog2 = 6;
  localparam int unsigned GainLog2 = 13;
  localparam int unsigned SumW = PmW + BlockLog2;
  localparam int unsigned AngleW = 32;
  localparam int unsigned StepShift = GainLog2 - (PhaseW - AngleW);

  // ===========================================================================
  // Block sums
  // ===========================================================================

  logic        [  NumChan-1:0][     SumW-1:0] sum_re_q;
  logic        [  NumChan-1:0][     SumW-1:0] sum_im_q;
  logic        [  NumChan-1:0][BlockLog2-1:0] count_q;
  logic signed [     SumW-1:0]                next_re;
  logic signed [     SumW-1:0]                next_im;
  logic                                       block_end;
  logic                                       det_valid_q;
  logic signed [     SumW-1:0]                det_re_q;
  logic signed [     SumW-1:0]                det_im_q;
  logic        [    ChanW-1:0]                det_chan_q;

  logic        [     SumW-1:0]                sel_re;
  logic        [     SumW-1:0]                sel_im;
  logic        [BlockLog2-1:0]                sel_count;

  // the sums are read through the one-hot copy of the channel, so the
  // channel register drives no wide select
  pick_set_t                                  sum_re_set;
  pick_set_t                                  sum_im_set;
  pick_set_t                                  count_set;

  always_comb begin
    sum_re_set = '0;
    sum_im_set = '0;
    count_set  = '0;
    for (int c = 0; c < NumChan; c++) begin
      sum_re_set[c] = MathW'(sum_re_q[c]);
      sum_im_set[c] = MathW'(sum_im_q[c]);
      count_set[c]  = MathW'(count_q[c]);
    end
  end

  assign sel_re    = SumW'(pick_hot(PickMax'(sel_i), sum_re_set));
  assign sel_im    = SumW'(pick_hot(PickMax'(sel_i), sum_im_set));
  assign sel_count = BlockLog2'(pick_hot(PickMax'(sel_i), count_set));

  assign next_re   = $signed(sel_re) + SumW'(re_i);
  assign next_im   = $signed(sel_im) + SumW'(im_i);
  assign block_end = &sel_count;

  logic [NumChan-1:0] take;

  for (genvar c = 0; c < NumChan; c++) begin : g_sum
    assign take[c] = valid_i && active_i[c] && sel_i[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum_re_q[c] <= '0;
        sum_im_q[c] <= '0;
        count_q[c]  <= '0;
      end else if (!active_i[c]) begin
        sum_re_q[c] <= '0;
        sum_im_q[c] <= '0;
        count_q[c]  <= '0;
      end else if (take[c]) begin
        count_q[c]  <= count_q[c] + BlockLog2'(1);
        sum_re_q[c] <= block_end ? '0 : next_re;
        sum_im_q[c] <= block_end ? '0 : next_im;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_valid_q <= 1'b0;
      det_re_q    <= '0;
      det_im_q    <= '0;
      det_chan_q  <= '0;
    end else begin
      det_valid_q <= (|take) && block_end;
      if ((|take) && block_end) begin
        det_re_q   <= next_re;
        det_im_q   <= next_im;
        det_chan_q <= chan_i;
      end
    end
  end

  // ===========================================================================
  // Tangent detector
  // ===========================================================================

  logic                                   cordic_valid;
  logic        [       SumW:0]            cordic_mag;
  logic        [   AngleW-1:0]            cordic_angle;
  logic        [CordicLat-1:0][ChanW-1:0] chan_pipe_q;
  logic signed [   AngleW-1:0]            error;
  logic        [    ChanW-1:0]            error_chan;
  logic                                   unused_mag;

  tg_cordic #(
      .InW(SumW)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(det_valid_q),
      .x_i    (det_re_q),
      .y_i    (det_im_q),
      .valid_o(cordic_valid),
      .mag_o  (cordic_mag),
      .angle_o(cordic_angle)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_pipe_q <= '0;
    end else begin
      chan_pipe_q <= {chan_pipe_q[CordicLat-2:0], det_chan_q};
    end
  end

  // fold the angle into [-1/4, 1/4), so the sign of I is ignored
  assign error      = {cordic_angle[AngleW-2], cordic_angle[AngleW-2:0]};
  assign error_chan = chan_pipe_q[CordicLat-1];
  assign unused_mag = ^cordic_mag;

  // ===========================================================================
  // Phase update
  // ===========================================================================

  logic        [NumChan-1:0][PhaseW-1:0] phase_q;
  logic signed [ PhaseW-1:0]             step;

  assign step = PhaseW'(error) <<< (PhaseW - AngleW) >>> GainLog2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      for (int c = 0; c < NumChan; c++) begin
        if (!active_i[c]) begin
          phase_q[c] <= '0;
        end else if (cordic_valid && (error_chan == ChanW'(c))) begin
          phase_q[c] <= phase_q[c] + step;
        end
      end
    end
  end

  assign phase_o = phase_q;

  `TG_ASSERT_INIT(a_gain_fits, StepShift < PhaseW)
  `TG_ASSERT(a_sel_matches, sel_i == NumChan'(1) << chan_i)
  `TG_ASSERT_KNOWN(a_phase_known, phase_o)
  `TG_ASSERT_IMPL(a_detector_range, cordic_valid,
                  (error >= -(32'sd1 <<< 30)) && (error < (32'sd1 <<< 30)))

endmodule
