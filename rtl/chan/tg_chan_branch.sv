// -----------------------------------------------------------------------------
// tg_chan_branch.sv : acquisition and loop branches of the channel stream
// -----------------------------------------------------------------------------

module tg_chan_branch
  import tg_pkg::*;
  import tg_chan_coef_pkg::*;
#(
    parameter int unsigned CsLat = tg_pkg::ChanLatency
) (
    input logic clk_i,
    input logic rst_ni,

    input cs_sample_t               cs_i,
    input power_law_e [NumChan-1:0] power_law_i,

    output acq_sample_t  acq_o,
    output loop_sample_t loop_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned FrameW = $clog2(DecLoop);
  localparam int unsigned PowerLat = 10;
  localparam int unsigned Hb1Start = PowerLat;  // after the even shift
  localparam int unsigned Hb2Start = Hb1Start + 9;  // Hb1 output of channel 0
  localparam int unsigned Hb3Start = Hb2Start + 11;  // Hb2 output of channel 0
  localparam int unsigned Hb3Lead = 2;  // RAM reads ahead of the start
  localparam int unsigned LoopSlot = 23;  // loop_o one cycle later

  // Cycle 0 follows the first edge out of reset, one cycle after release, so
  // the count starts one further back than the latency alone.
  localparam logic [FrameW-1:0] FrameReset = FrameW'((DecLoop - ((CsLat + 1) % DecLoop)) % DecLoop);

  // ===========================================================================
  // Frame counter
  // ===========================================================================

  // frame_q is the ADC index modulo 1024 of the channel-0 sample of the
  // current R_CH frame, plus the slot offset 4c.
  logic [FrameW-1:0] frame_q;
  logic              running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q   <= FrameReset;
      running_q <= 1'b0;
    end else begin
      frame_q <= frame_q + 1'b1;
      if (frame_q == '1) begin
        running_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Power law
  // ===========================================================================

  logic                    pow_valid;
  logic        [ChanW-1:0] pow_chan;
  logic        [      2:0] pow_index;
  logic signed [ AcqW-1:0] pow_re;
  logic signed [ AcqW-1:0] pow_im;

  tg_chan_power #(
      .TagW(3)
  ) u_power (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cs_i.valid),
      .in_chan_i  (cs_i.chan),
      .in_tag_i   (frame_q[6:4]),
      .in_law_i   (power_law_i[cs_i.chan]),
      .in_re_i    (cs_i.re),
      .in_im_i    (cs_i.im),
      .out_valid_o(pow_valid),
      .out_chan_o (pow_chan),
      .out_tag_o  (pow_index),
      .out_re_o   (pow_re),
      .out_im_o   (pow_im)
  );

  // ===========================================================================
  // Half-band cascade
  // ===========================================================================

  logic        [      4:0] hb1_phase;
  logic        [      5:0] hb2_phase;
  logic        [      6:0] hb3_phase;
  logic                    hb1_valid;
  logic        [ChanW-1:0] hb1_chan;
  logic        [      1:0] hb1_index;
  logic signed [ AcqW-1:0] hb1_re;
  logic signed [ AcqW-1:0] hb1_im;
  logic                    hb2_valid;
  logic        [ChanW-1:0] hb2_chan;
  logic                    hb2_index;
  logic signed [ AcqW-1:0] hb2_re;
  logic signed [ AcqW-1:0] hb2_im;
  logic                    hb3_valid;
  logic        [ChanW-1:0] hb3_chan;
  logic                    hb3_tag;
  logic signed [ AcqW-1:0] hb3_re;
  logic signed [ AcqW-1:0] hb3_im;

  assign hb1_phase = frame_q[4:0] - 5'(Hb1Start);
  assign hb2_phase = frame_q[5:0] - 6'(Hb2Start);
  assign hb3_phase = frame_q[6:0] - 7'(Hb3Start - Hb3Lead);

  tg_chan_dec2 #(
      .NumTaps (7),
      .HalfBand(1'b1),
      .NumMul  (1),
      .InW     (AcqW),
      .OutW    (AcqW),
      .TagW    (2),
      .NumTerms(Hb1CoefNum),
      .Coef    (Hb1Coef)
  ) u_hb1 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (pow_valid),
      .in_chan_i   (pow_chan),
      .in_even_i   (!pow_index[0]),
      .in_tag_i    (pow_index[2:1]),
      .in_re_i     (pow_re),
      .in_im_i     (pow_im),
      .start_i     (!hb1_phase[4] && (hb1_phase[1:0] == 2'd0)),
      .start_chan_i(hb1_phase[3:2]),
      .out_valid_o (hb1_valid),
      .out_chan_o  (hb1_chan),
      .out_tag_o   (hb1_index),
      .out_re_o    (hb1_re),
      .out_im_o    (hb1_im)
  );

  tg_chan_dec2 #(
      .NumTaps (15),
      .HalfBand(1'b1),
      .NumMul  (1),
      .InW     (AcqW),
      .OutW    (AcqW),
      .TagW    (1),
      .NumTerms(Hb2CoefNum),
      .Coef    (Hb2Coef)
  ) u_hb2 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (hb1_valid),
      .in_chan_i   (hb1_chan),
      .in_even_i   (!hb1_index[0]),
      .in_tag_i    (hb1_index[1]),
      .in_re_i     (hb1_re),
      .in_im_i     (hb1_im),
      .start_i     (!hb2_phase[5] && (hb2_phase[2:0] == 3'd0)),
      .start_chan_i(hb2_phase[4:3]),
      .out_valid_o (hb2_valid),
      .out_chan_o  (hb2_chan),
      .out_tag_o   (hb2_index),
      .out_re_o    (hb2_re),
      .out_im_o    (hb2_im)
  );

  // The third line is held in RAM, whose reads start Hb3Lead cycles before
  // the engine takes the channel.
  tg_chan_dec2_ram #(
      .NumTaps (63),
      .InW     (AcqW),
      .OutW    (AcqW),
      .TagW    (1),
      .NumTerms(Hb3CoefNum),
      .Coef    (Hb3Coef)
  ) u_hb3 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (hb2_valid),
      .in_chan_i   (hb2_chan),
      .in_even_i   (!hb2_index),
      .in_tag_i    (1'b0),
      .in_re_i     (hb2_re),
      .in_im_i     (hb2_im),
      .start_i     (hb3_phase[4:0] == 5'd0),
      .start_chan_i(hb3_phase[6:5]),
      .out_valid_o (hb3_valid),
      .out_chan_o  (hb3_chan),
      .out_tag_o   (hb3_tag),
      .out_re_o    (hb3_re),
      .out_im_o    (hb3_im)
  );

  assign acq_o.valid = hb3_valid && running_q;
  assign acq_o.chan  = hb3_chan;
  assign acq_o.re    = hb3_re;
  assign acq_o.im    = hb3_im;

  // ===========================================================================
  // Loop branch
  // ===========================================================================

  // Channel c closes a loop sample at ADC index 256c modulo 1024, and its
  // sample leaves in cycle 256c + 24 of the 1024-cycle frame.
  logic                      loop_dec;
  logic         [FrameW-1:0] loop_phase;
  loop_sample_t              loop_smp;

  assign loop_dec   = (frame_q[7:4] == 4'd0) && (frame_q[9:8] == frame_q[3:2]);
  assign loop_phase = frame_q - FrameW'(LoopSlot);

  tg_chan_loop u_loop (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cs_i.valid),
      .in_chan_i  (cs_i.chan),
      .in_dec_i   (loop_dec),
      .in_re_i    (cs_i.re),
      .in_im_i    (cs_i.im),
      .emit_i     (loop_phase[7:0] == 8'd0),
      .emit_chan_i(loop_phase[9:8]),
      .loop_o     (loop_smp)
  );

  always_comb begin
    loop_o       = loop_smp;
    loop_o.valid = loop_smp.valid && running_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(a_cs_slot, cs_i.valid, (frame_q[1:0] == 2'd0) && (cs_i.chan == frame_q[3:2]))
  `TG_ASSERT_IMPL(a_epoch_valid, cs_i.epoch, cs_i.valid)
  `TG_ASSERT_IMPL(a_acq_index, hb3_valid && running_q, !hb3_tag)
  `TG_ASSERT_KNOWN(a_acq_valid_known, acq_o.valid)
  `TG_ASSERT_KNOWN(a_loop_valid_known, loop_o.valid)

endmodule
