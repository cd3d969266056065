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
  localparam int unsigned AgeW = 16;
  localparam int unsigned RateMulW = RateW + AgeW + 1;
  localparam int unsigned HalfW = RateMulW - 9;
  localparam int unsigned NcoW = FreqW - FreqFracW;
  localparam int unsigned IfW = NcoW + 3;
  localparam int unsigned ScaleW = 33;
  localparam int unsigned WordMulW = IfW + ScaleW;
  localparam int unsigned WordShift = NcoW + 1;

  localparam logic signed [IfW-1:0] ThreeQuarterFs = IfW'(3) <<< (NcoW - 1);

  // ===========================================================================
  // Tick detection and capture
  // ===========================================================================

  loop_status_t             sel;
  logic                     unused_sel;
  logic         [TimeW-1:0] tick_prev_q;
  logic                     trigger;
  logic         [     31:0] age_full;
  logic         [ AgeW-1:0] age;

  assign sel = loop_i[dds_chan_i];
  assign trigger = (sel.t_tick != tick_prev_q);
  assign age_full = time_i + 32'(DdsLat) - sel.t_tick[31:0];

  // lock and amplitude fields are read by the records only
  assign unused_sel = ^{sel.mode, sel.bw, sel.freq_lock, sel.phase_lock, sel.lock_metric,
                        sel.phase_var, sel.phase_dev, sel.amplitude};
  assign age = (|age_full[31:AgeW]) ? '1 : age_full[AgeW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_prev_q <= '0;
    end else begin
      tick_prev_q <= sel.t_tick;
    end
  end

  // ===========================================================================
  // Frequency at the update
  // ===========================================================================

  logic        [    DdsLat:1] valid_q;
  logic signed [   FreqW-1:0] freq_q      [1:4];
  logic signed [   RateW-1:0] rate_q;
  logic signed [      AgeW:0] age_q;
  logic signed [RateMulW-1:0] ramp;
  logic signed [   HalfW-1:0] ramp_top;
  logic                       unused_ramp;
  logic signed [   HalfW-1:0] half_q;
  logic signed [     FreqW:0] freq_sum;
  logic signed [   FreqW-1:0] freq_now_q;
  logic signed [     IfW-1:0] if_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DdsLat-1:1], trigger};
    end
  end

  always_ff @(posedge clk_i) begin
    if (trigger) begin
      freq_q[1] <= sel.freq;
      rate_q    <= sel.rate;
      age_q     <= {1'b0, age};
    end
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
      .b_i  (age_q),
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
  `TG_ASSERT_IMPL(a_if_positive, valid_q[6], !if_q[IfW-1])
  `TG_ASSERT_KNOWN(a_valid_known, valid_o)

endmodule
