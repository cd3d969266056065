// -----------------------------------------------------------------------------
// tg_chan.sv : four-channel mixer, decimator and branch section
// -----------------------------------------------------------------------------

module tg_chan
  import tg_pkg::*;
  import tg_chan_coef_pkg::*;
#(
    parameter int unsigned FrontLat = tg_pkg::FrontLatency
) (
    input logic clk_i,
    input logic rst_ni,

    input bb_sample_t                bb_i,
    input nco_update_t               nco_i,
    input logic        [NumChan-1:0] chan_enable_i,
    input logic                      epoch_req_i,
    input power_law_e  [NumChan-1:0] power_law_i,

    output cs_sample_t                                 cs_o,
    output acq_sample_t                                acq_o,
    output loop_sample_t                               loop_o,
    output logic         [NumChan-1:0][CarrPhaseW-1:0] epoch_phase_o,
    output logic                                       epoch_phase_valid_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned NumLane = NumChan / 2;
  localparam int unsigned FrameW = $clog2(DecCh);
  localparam int unsigned FirLat = 28;  // bb_i to cs_o, channel 0
  localparam int unsigned CsLat = FrontLat + FirLat;  // ADC port to cs_o
  localparam int unsigned StartW = $clog2(CsLat + 1);
  localparam int unsigned CicW = 26;
  localparam int unsigned CicShift = 8;
  localparam int unsigned FirInW = 17;
  localparam int unsigned FirTaps = 11;
  localparam int unsigned FirMul = 2;
  localparam int unsigned LaneTagW = 1;  // epoch
  localparam int unsigned LaneLat = 13;  // load to lane output, first channel

  // Cycle 0 follows the first edge out of reset, one cycle after release, so
  // the count starts one further back than the latency alone.
  localparam logic [FrameW-1:0] FrameReset = FrameW'((DecCh - ((FrontLat + 1) % DecCh)) % DecCh);

  // ===========================================================================
  // Frame counter
  // ===========================================================================

  // frame_q is the ADC index modulo 16 of the sample on bb_i
  logic [FrameW-1:0] frame_q;
  logic [StartW-1:0] start_count_q;
  logic              nco_advance;
  logic              running;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q       <= FrameReset;
      start_count_q <= '0;
    end else begin
      frame_q <= frame_q + 1'b1;
      if (!running) begin
        start_count_q <= start_count_q + 1'b1;
      end
    end
  end

  // The NCOs hold their phase at zero until sample 0 is on bb_i, so the
  // phase of a sample never depends on L_F or on words written earlier.
  assign nco_advance = (start_count_q > StartW'(FrontLat));
  assign running     = (start_count_q == StartW'(CsLat));

  // ===========================================================================
  // Epoch request
  // ===========================================================================

  // Delay the request to the cycle in which its R_BB sample is on bb_i.
  logic [FrontLat-1:0] epoch_pipe_q;
  logic                epoch_bb;
  logic                epoch_armed_q;
  logic                epoch_tag;
  logic [         2:0] snap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_pipe_q <= '0;
    end else begin
      epoch_pipe_q <= {epoch_pipe_q[FrontLat-2:0], epoch_req_i};
    end
  end

  assign epoch_bb  = epoch_pipe_q[FrontLat-1];
  assign epoch_tag = (frame_q == '0) && (epoch_armed_q || epoch_bb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_armed_q <= 1'b0;
      snap_q        <= '0;
    end else begin
      if (frame_q == '0) begin
        epoch_armed_q <= 1'b0;
      end else if (epoch_bb) begin
        epoch_armed_q <= 1'b1;
      end
      snap_q <= {snap_q[1:0], epoch_bb};
    end
  end

  // ===========================================================================
  // Mixer lanes
  // ===========================================================================

  logic                                       lane_load;
  logic signed [     BbW-1:0]                 lane_re;
  logic signed [     BbW-1:0]                 lane_im;
  logic        [LaneTagW-1:0]                 lane_tag;
  logic        [ NumChan-1:0]                 freq_we;
  logic        [ NumChan-1:0][CarrPhaseW-1:0] carr_phase;
  logic        [ NumLane-1:0]                 lane_sub;
  logic        [LaneTagW-1:0]                 lane_out_tag[NumLane];
  logic signed [    CicW-1:0]                 lane_out_re [NumLane];
  logic signed [    CicW-1:0]                 lane_out_im [NumLane];

  assign lane_load = !frame_q[0];
  assign lane_re   = bb_i.valid ? bb_i.re : '0;
  assign lane_im   = bb_i.valid ? bb_i.im : '0;
  assign lane_tag  = epoch_tag;

  for (genvar c = 0; c < NumChan; c++) begin : g_freq_we
    assign freq_we[c] = nco_i.valid && (nco_i.chan == ChanW'(c));
  end

  for (genvar l = 0; l < NumLane; l++) begin : g_lane
    tg_chan_lane #(
        .TagW(LaneTagW),
        .CicW(CicW)
    ) u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .load_i      (lane_load),
        .advance_i   (nco_advance),
        .re_i        (lane_re),
        .im_i        (lane_im),
        .tag_i       (lane_tag),
        .enable_i    (chan_enable_i[2*l+:2]),
        .freq_we_i   (freq_we[2*l+:2]),
        .freq_i      (nco_i.freq),
        .carr_phase_o(carr_phase[2*l+:2]),
        .out_sub_o   (lane_sub[l]),
        .out_tag_o   (lane_out_tag[l]),
        .out_re_o    (lane_out_re[l]),
        .out_im_o    (lane_out_im[l])
    );
  end

  // ===========================================================================
  // Epoch phase snapshot
  // ===========================================================================

  // Channels 0 and 2 step one cycle after the sample is on bb_i, channels 1
  // and 3 one cycle later. Each phase is taken in its own step cycle.
  logic [NumChan-1:0][CarrPhaseW-1:0] epoch_phase_q;
  logic                               epoch_phase_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_phase_q       <= '0;
      epoch_phase_valid_q <= 1'b0;
    end else begin
      for (int c = 0; c < NumChan; c++) begin
        if (snap_q[c%2]) begin
          epoch_phase_q[c] <= carr_phase[c];
        end
      end
      epoch_phase_valid_q <= snap_q[1];
    end
  end

  assign epoch_phase_o       = epoch_phase_q;
  assign epoch_phase_valid_o = epoch_phase_valid_q;

  // ===========================================================================
  // CIC decimation and combs
  // ===========================================================================

  // Hold the integrator outputs at indices 0 mod 8 and feed the combs one
  // channel every other cycle. Both are timed from the frame counter, never
  // from the sample tags, which are undefined until the lanes have filled.
  logic        [ FrameW-1:0] lane_frame;
  logic                      hold_now;
  logic signed [   CicW-1:0] hold_re_q    [NumChan];
  logic signed [   CicW-1:0] hold_im_q    [NumChan];
  logic        [NumChan-1:0] hold_epoch_q;
  logic        [ FrameW-1:0] comb_frame;
  logic                      comb_valid;
  logic        [  ChanW-1:0] comb_chan;
  logic        [        1:0] comb_tag;
  logic                      fir_in_valid;
  logic        [  ChanW-1:0] fir_in_chan;
  logic        [        1:0] fir_in_tag;
  logic signed [ FirInW-1:0] fir_in_re;
  logic signed [ FirInW-1:0] fir_in_im;

  // index modulo 16 at the lane output, first channel of the lane
  assign lane_frame = frame_q - FrameW'(LaneLat);
  assign hold_now   = (lane_frame[2:1] == 2'd0);

  for (genvar c = 0; c < NumChan; c++) begin : g_hold
    logic hold_we;

    assign hold_we = hold_now && (lane_frame[0] == 1'(c % 2));

    always_ff @(posedge clk_i) begin
      if (hold_we) begin
        hold_re_q[c] <= lane_out_re[c/2];
        hold_im_q[c] <= lane_out_im[c/2];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_epoch_q[c] <= 1'b0;
      end else if (hold_we) begin
        hold_epoch_q[c] <= lane_out_tag[c/2][0];
      end
    end
  end

  // comb slot 2c for channel c, even samples in the first half
  assign comb_frame = frame_q - FrameW'(LaneLat + 1);
  assign comb_valid = !comb_frame[0];
  assign comb_chan  = comb_frame[2:1];
  assign comb_tag   = {!comb_frame[3], hold_epoch_q[comb_chan]};

  // The hold register of the comb's channel is picked by a one-hot select
  // taken from the frame counter one cycle ahead, one copy per part. Its
  // reset value is the pick of the first cycle out of reset.
  localparam logic [FrameW-1:0] FirstComb = FrameReset - FrameW'(LaneLat + 1);
  localparam logic [NumChan-1:0] FirstPick = NumChan'(1) << FirstComb[2:1];

  logic signed [CicW-1:0] comb_in[2];

  for (genvar p = 0; p < 2; p++) begin : g_comb_pick
    logic [  ChanW-1:0] next_chan;
    logic [NumChan-1:0] pick_q;

    assign next_chan = ChanW'((frame_q - FrameW'(LaneLat)) >> 1);

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pick_q <= FirstPick;
      end else begin
        for (int c = 0; c < NumChan; c++) begin
          pick_q[c] <= (next_chan == ChanW'(c));
        end
      end
    end

    always_comb begin
      comb_in[p] = '0;
      for (int c = 0; c < NumChan; c++) begin
        if (p == 0) begin
          comb_in[p] = comb_in[p] | (hold_re_q[c] & {CicW{pick_q[c]}});
        end else begin
          comb_in[p] = comb_in[p] | (hold_im_q[c] & {CicW{pick_q[c]}});
        end
      end
    end
  end

  tg_chan_comb #(
      .Order(4),
      .InW  (CicW),
      .OutW (FirInW),
      .Shift(CicShift),
      .TagW (2)
  ) u_comb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (comb_valid),
      .in_chan_i  (comb_chan),
      .in_tag_i   (comb_tag),
      .in_re_i    (comb_in[0]),
      .in_im_i    (comb_in[1]),
      .out_valid_o(fir_in_valid),
      .out_chan_o (fir_in_chan),
      .out_tag_o  (fir_in_tag),
      .out_re_o   (fir_in_re),
      .out_im_o   (fir_in_im)
  );

  // ===========================================================================
  // Compensating FIR
  // ===========================================================================

  logic                    fir_start;
  logic        [ChanW-1:0] fir_start_chan;
  logic                    fir_out_valid;
  logic        [ChanW-1:0] fir_out_chan;
  logic                    fir_out_epoch;
  logic signed [  CsW-1:0] fir_out_re;
  logic signed [  CsW-1:0] fir_out_im;

  assign fir_start      = (frame_q[1:0] == 2'd3);
  assign fir_start_chan = frame_q[3:2];

  tg_chan_dec2 #(
      .NumTaps (FirTaps),
      .HalfBand(1'b0),
      .NumMul  (FirMul),
      .InW     (FirInW),
      .OutW    (CsW),
      .TagW    (1),
      .NumTerms(ChanCoefNum),
      .Coef    (ChanCoef)
  ) u_fir (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (fir_in_valid),
      .in_chan_i   (fir_in_chan),
      .in_even_i   (fir_in_tag[1]),
      .in_tag_i    (fir_in_tag[0]),
      .in_re_i     (fir_in_re),
      .in_im_i     (fir_in_im),
      .start_i     (fir_start),
      .start_chan_i(fir_start_chan),
      .out_valid_o (fir_out_valid),
      .out_chan_o  (fir_out_chan),
      .out_tag_o   (fir_out_epoch),
      .out_re_o    (fir_out_re),
      .out_im_o    (fir_out_im)
  );

  assign cs_o.valid = fir_out_valid && running;
  assign cs_o.chan  = fir_out_chan;
  assign cs_o.epoch = fir_out_valid && running && fir_out_epoch;
  assign cs_o.re    = fir_out_re;
  assign cs_o.im    = fir_out_im;

  // ===========================================================================
  // Branch section
  // ===========================================================================

  tg_chan_branch #(
      .CsLat(CsLat)
  ) u_branch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cs_i       (cs_o),
      .power_law_i(power_law_i),
      .acq_o      (acq_o),
      .loop_o     (loop_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_INIT(a_front_lat, FrontLat >= 2)
  `TG_ASSERT_IMPL(a_bb_in_sample_cycle, bb_i.valid, !frame_q[0])
  `TG_ASSERT_IMPL(a_epoch_on_frame, epoch_bb, frame_q == '0)
  `TG_ASSERT_KNOWN(a_epoch_req_known, epoch_req_i)
  `TG_ASSERT_KNOWN(a_nco_valid_known, nco_i.valid)
  `TG_ASSERT_KNOWN(a_cs_valid_known, cs_o.valid)
  for (genvar l = 0; l < NumLane; l++) begin : g_lane_assert
    `TG_ASSERT_IMPL(a_lane_sub_slot, lane_sub[l], lane_frame[0])
    `TG_ASSERT_IMPL(a_lane_epoch_slot, lane_out_tag[l][0], lane_frame[3:1] == 3'd0)
  end
  `TG_ASSERT_IMPL(a_comb_pick, comb_valid, g_comb_pick[0].pick_q[comb_chan])
  `TG_ASSERT_IMPL(a_cs_slot, cs_o.valid,
                  (frame_q[1:0] == 2'd0) && (cs_o.chan == frame_q[3:2] + 2'd1))

endmodule
