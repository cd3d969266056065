// -----------------------------------------------------------------------------
// tg_meas_dds.sv : coherent-reference DDS word from the loop
// -----------------------------------------------------------------------------

module tg_meas_dds
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         [       31:0] time_i,
    input loop_status_t [NumChan-1:0] loop_i,
    input logic         [  ChanW-1:0] dds_chan_i,
    input logic         [       31:0] scale_i,

    output logic [31:0] word_o,
    output logic        valid_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned DdsLat = 10;
  localparam int unsigned SettleWait = 64;
  localparam int unsigned WaitW = $clog2(SettleWait + 1);
  localparam int unsigned TickLowW = 16;
  localparam int unsigned AlphaLog2 = 6;
  localparam int unsigned BetaLog2 = 14;
  localparam int unsigned SlopeFracW = 16;
  localparam int unsigned SlopeW = RateW + SlopeFracW;
  localparam int unsigned SnapLog2 = 28;
  localparam int unsigned TickOffset = 576;
  localparam int unsigned AgeW = 16;
  localparam int unsigned RateMulW = RateW + AgeW + 1;
  localparam int unsigned HalfW = RateMulW - 9;
  localparam int unsigned NcoW = FreqW - FreqFracW;
  localparam int unsigned IfW = NcoW + 3;
  localparam int unsigned ScaleW = 33;
  localparam int unsigned WordMulW = IfW + ScaleW;
  localparam int unsigned WordShift = NcoW + 1;

  localparam logic signed [IfW-1:0] ThreeQuarterFs = IfW'(3) <<< (NcoW - 1);
  localparam logic signed [31:0] AgeMax = 32'sd65535;
  localparam logic signed [31:0] AgeMin = -32'sd65536;

  // ===========================================================================
  // Tick detection
  // ===========================================================================

  // The loop writes t_tick first and the frequency and rate up to 64 cycles
  // later, so the channel is read only after that wait.
  logic [NumChan-1:0]               tick_seen;
  logic [NumChan-1:0][TickLowW-1:0] tick_low_q;
  logic [  ChanW-1:0]               seen_chan;
  logic                             wait_valid_q;
  logic [  ChanW-1:0]               wait_chan_q;
  logic [  WaitW-1:0]               wait_count_q;
  logic                             wait_done;

  for (genvar c = 0; c < NumChan; c++) begin : g_tick
    assign tick_seen[c] = loop_i[c].t_tick[TickLowW-1:0] != tick_low_q[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tick_low_q[c] <= '0;
      end else begin
        tick_low_q[c] <= loop_i[c].t_tick[TickLowW-1:0];
      end
    end
  end

  always_comb begin
    seen_chan = '0;
    for (int c = 0; c < NumChan; c++) begin
      if (tick_seen[c]) begin
        seen_chan = ChanW'(c);
      end
    end
  end

  assign wait_done = wait_valid_q && (wait_count_q == WaitW'(SettleWait));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= 1'b0;
      wait_chan_q  <= '0;
      wait_count_q <= '0;
    end else if (|tick_seen) begin
      wait_valid_q <= 1'b1;
      wait_chan_q  <= seen_chan;
      wait_count_q <= WaitW'(1);
    end else if (wait_done) begin
      wait_valid_q <= 1'b0;
    end else if (wait_valid_q) begin
      wait_count_q <= wait_count_q + WaitW'(1);
    end
  end

  // ===========================================================================
  // Frequency smoother
  // ===========================================================================

  // The loop-branch CIC passes a strong tone's sidebands as an alias near
  // 9 kHz, which the frequency and rate integrators of a wide loop follow.
  // Each channel keeps its own frequency and rate estimates, which follow a
  // ramp without lag and take a jump above about 44 Hz at once.
  logic        [NumChan-1:0][ FreqW-1:0] smooth_q;
  logic        [NumChan-1:0][SlopeW-1:0] slope_q;
  logic        [NumChan-1:0][      31:0] smooth_tick_q;
  logic                                  read_valid_q;
  logic        [  ChanW-1:0]             read_chan_q;
  logic signed [  FreqW-1:0]             read_freq_q;
  logic signed [  RateW-1:0]             read_rate_q;
  logic        [       31:0]             read_tick_q;
  logic signed [  FreqW-1:0]             read_old_q;
  logic signed [ SlopeW-1:0]             read_slope_q;
  logic signed [    FreqW:0]             predict_sum;
  logic                                  predict_valid_q;
  logic        [  ChanW-1:0]             predict_chan_q;
  logic signed [  FreqW-1:0]             predict_freq_q;
  logic signed [  RateW-1:0]             predict_rate_q;
  logic        [       31:0]             predict_tick_q;
  logic signed [ SlopeW-1:0]             predict_slope_q;
  logic signed [  FreqW-1:0]             predict_q;
  logic                                  resid_valid_q;
  logic        [  ChanW-1:0]             resid_chan_q;
  logic signed [  FreqW-1:0]             resid_freq_q;
  logic signed [  RateW-1:0]             resid_rate_q;
  logic        [       31:0]             resid_tick_q;
  logic signed [  FreqW-1:0]             resid_predict_q;
  logic signed [ SlopeW-1:0]             resid_slope_q;
  logic signed [    FreqW:0]             resid_q;
  logic                                  snap;
  logic signed [  FreqW-1:0]             smooth_next;
  logic signed [   SlopeW:0]             slope_sum;
  logic signed [ SlopeW-1:0]             slope_next;
  logic                                  written_q;
  logic        [  ChanW-1:0]             written_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q    <= 1'b0;
      read_chan_q     <= '0;
      predict_valid_q <= 1'b0;
      predict_chan_q  <= '0;
      resid_valid_q   <= 1'b0;
      resid_chan_q    <= '0;
      written_q       <= 1'b0;
      written_chan_q  <= '0;
    end else begin
      read_valid_q    <= wait_done;
      read_chan_q     <= wait_chan_q;
      predict_valid_q <= read_valid_q;
      predict_chan_q  <= read_chan_q;
      resid_valid_q   <= predict_valid_q;
      resid_chan_q    <= predict_chan_q;
      written_q       <= resid_valid_q;
      written_chan_q  <= resid_chan_q;
    end
  end

  // operand select
  always_ff @(posedge clk_i) begin
    read_freq_q  <= loop_i[wait_chan_q].freq;
    read_rate_q  <= loop_i[wait_chan_q].rate;
    read_tick_q  <= loop_i[wait_chan_q].t_tick[31:0];
    read_old_q   <= smooth_q[wait_chan_q];
    read_slope_q <= slope_q[wait_chan_q];
  end

  // prediction from the smoothed rate in whole units
  assign predict_sum = (FreqW + 1)'(read_old_q) + (FreqW + 1)'(read_slope_q >>> SlopeFracW);

  always_ff @(posedge clk_i) begin
    if (predict_sum[FreqW] != predict_sum[FreqW-1]) begin
      predict_q <= predict_sum[FreqW] ? {1'b1, {(FreqW - 1) {1'b0}}} : {1'b0, {(FreqW - 1) {1'b1}}};
    end else begin
      predict_q <= predict_sum[FreqW-1:0];
    end
    predict_freq_q  <= read_freq_q;
    predict_rate_q  <= read_rate_q;
    predict_tick_q  <= read_tick_q;
    predict_slope_q <= read_slope_q;
  end

  // residual against the prediction
  always_ff @(posedge clk_i) begin
    resid_q         <= (FreqW + 1)'(predict_freq_q) - (FreqW + 1)'(predict_q);
    resid_freq_q    <= predict_freq_q;
    resid_predict_q <= predict_q;
    resid_rate_q    <= predict_rate_q;
    resid_tick_q    <= predict_tick_q;
    resid_slope_q   <= predict_slope_q;
  end

  // The frequency update lies between the prediction and the loop frequency,
  // so it cannot leave the 48-bit range. The rate update is clipped.
  assign snap = (resid_q[FreqW:SnapLog2] != '0) && (resid_q[FreqW:SnapLog2] != '1);
  assign smooth_next = snap ? resid_freq_q : resid_predict_q + FreqW'(resid_q >>> AlphaLog2);
  assign slope_sum = (SlopeW + 1)'(resid_slope_q)
                   + (SlopeW + 1)'((SlopeW + 1)'(resid_q) <<< (SlopeFracW - BetaLog2));

  always_comb begin
    if (snap) begin
      slope_next = SlopeW'(resid_rate_q) <<< SlopeFracW;
    end else if (slope_sum[SlopeW] != slope_sum[SlopeW-1]) begin
      slope_next = slope_sum[SlopeW] ? {1'b1, {(SlopeW - 1) {1'b0}}} : {1'b0, {(SlopeW - 1) {1'b1}}};
    end else begin
      slope_next = slope_sum[SlopeW-1:0];
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_smooth
    logic we;

    assign we = resid_valid_q && (resid_chan_q == ChanW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        smooth_q[c]      <= '0;
        slope_q[c]       <= '0;
        smooth_tick_q[c] <= '0;
      end else if (we) begin
        smooth_q[c]      <= smooth_next;
        slope_q[c]       <= slope_next;
        smooth_tick_q[c] <= resid_tick_q;
      end
    end
  end

  // ===========================================================================
  // Update trigger
  // ===========================================================================

  logic [ChanW-1:0] dds_chan_q;
  logic             trigger;
  logic [     31:0] base_q;
  logic [     31:0] tick_q;
  logic [     31:0] age_full;
  logic [     31:0] age_clip;
  logic             unused_loop;

  // lock, mode and amplitude fields are read by the records only
  always_comb begin
    unused_loop = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      unused_loop ^= ^{loop_i[c].mode, loop_i[c].bw, loop_i[c].freq_lock, loop_i[c].phase_lock,
                       loop_i[c].lock_metric, loop_i[c].phase_var, loop_i[c].phase_dev,
                       loop_i[c].amplitude, loop_i[c].t_tick[TimeW-1:32]};
    end
  end

  assign trigger = (written_q && (written_chan_q == dds_chan_i)) || (dds_chan_i != dds_chan_q);

  // The loop frequency is the NCO word held from 64 cycles after the tick
  // for one tick, so it is the carrier at the middle of that span. The age
  // is taken a cycle after the trigger from registered operands, because
  // dds_chan_i arrives late in the cycle.
  always_ff @(posedge clk_i) begin
    base_q <= time_i + 32'(DdsLat) - 32'(TickOffset);
    tick_q <= smooth_tick_q[dds_chan_i];
  end

  assign age_full = base_q - tick_q;

  always_comb begin
    if ($signed(age_full) > AgeMax) begin
      age_clip = AgeMax;
    end else if ($signed(age_full) < AgeMin) begin
      age_clip = AgeMin;
    end else begin
      age_clip = age_full;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dds_chan_q <= '0;
    end else begin
      dds_chan_q <= dds_chan_i;
    end
  end

  // ===========================================================================
  // Frequency at the update
  // ===========================================================================

  logic        [    DdsLat:1] valid_q;
  logic signed [   FreqW-1:0] freq_q      [1:4];
  logic signed [   RateW-1:0] rate_q;
  logic signed [      AgeW:0] age;
  logic signed [RateMulW-1:0] ramp;
  logic signed [   HalfW-1:0] ramp_top;
  logic                       unused_ramp;
  logic signed [   HalfW-1:0] half_q;
  logic signed [     FreqW:0] freq_sum;
  logic signed [   FreqW-1:0] freq_now_q;
  logic signed [     IfW-1:0] if_q;
  logic                       unused_age;

  assign unused_age = ^age_clip[31:AgeW+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DdsLat-1:1], trigger};
    end
  end

  // the multiplier registers the age on its input
  assign age = age_clip[AgeW:0];

  always_ff @(posedge clk_i) begin
    freq_q[1] <= smooth_q[dds_chan_i];
    rate_q    <= RateW'($signed(slope_q[dds_chan_i]) >>> SlopeFracW);
    freq_q[2] <= freq_q[1];
    freq_q[3] <= freq_q[2];
    freq_q[4] <= freq_q[3];
  end

  tg_mul #(
      .AW    (RateW),
      .BW    (AgeW + 1),
      .Stages(2)
  ) u_ramp_mul (
      .clk_i(clk_i),
      .a_i  (rate_q),
      .b_i  (age),
      .p_o  (ramp)
  );

  // rate times age over 1024, rounded to nearest
  assign ramp_top    = ramp[RateMulW-1:9];
  assign unused_ramp = ^ramp[8:0];
  assign freq_sum = (FreqW + 1)'(freq_q[4]) + (FreqW + 1)'(half_q >>> 1);

  always_ff @(posedge clk_i) begin
    half_q <= ramp_top + HalfW'(1);

    if (freq_sum[FreqW] != freq_sum[FreqW-1]) begin
      freq_now_q <= freq_sum[FreqW] ? {1'b1, {(FreqW - 1) {1'b0}}} : {1'b0, {(FreqW - 1) {1'b1}}};
    end else begin
      freq_now_q <= freq_sum[FreqW-1:0];
    end

    if_q <= ThreeQuarterFs - IfW'(freq_now_q >>> FreqFracW);
  end

  // ===========================================================================
  // Scale to the DDS reference
  // ===========================================================================

  logic signed [          WordMulW-1:0] word_prod;
  logic        [WordMulW-WordShift-1:0] word_round;
  logic        [                  31:0] word_q;

  tg_mul #(
      .AW    (IfW),
      .BW    (ScaleW),
      .Stages(3)
  ) u_scale_mul (
      .clk_i(clk_i),
      .a_i  (if_q),
      .b_i  ({1'b0, scale_i}),
      .p_o  (word_prod)
  );

  assign word_round = word_prod[WordMulW-1:WordShift]
                    + (WordMulW - WordShift)'(word_prod[WordShift-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else if (valid_q[DdsLat-1]) begin
      word_q <= (|word_round[WordMulW-WordShift-1:32]) ? '1 : word_round[31:0];
    end
  end

  assign word_o  = word_q;
  assign valid_o = valid_q[DdsLat];

  `TG_ASSERT_INIT(a_scale_width, WordMulW - WordShift > 32)
  `TG_ASSERT_ONEHOT0(a_one_tick_at_a_time, tick_seen)
  `TG_ASSERT_IMPL(a_ticks_apart, |tick_seen, !wait_valid_q)
  `TG_ASSERT_IMPL(a_if_positive, valid_q[6], !if_q[IfW-1])
  `TG_ASSERT_KNOWN(a_valid_known, valid_o)

endmodule
