// -----------------------------------------------------------------------------
// tg_rng_polar.sv : tone sum to phase, range phase and amplitude
// -----------------------------------------------------------------------------

module tg_rng_polar
  import tg_pkg::*;
#(
    parameter int unsigned AccW = 41,
    parameter int unsigned LenW = 24
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             valid_i,
    input logic [ChanW-1:0] chan_i,
    input logic [ToneW-1:0] tone_i,
    input logic [ AccW-1:0] re_i,
    input logic [ AccW-1:0] im_i,

    input logic [NumChan-1:0][LenW-1:0] len_i,

    output logic                  angle_valid_o,
    output logic [     ChanW-1:0] angle_chan_o,
    output logic [     ToneW-1:0] angle_tone_o,
    output logic [TonePhaseW-1:0] angle_o,

    output logic             valid_o,
    output logic [ChanW-1:0] chan_o,
    output logic [ToneW-1:0] tone_o,
    output logic [     15:0] amp_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned AmpW = 16;
  localparam int unsigned NumW = AccW + 2;
  localparam int unsigned DivLat = AmpW + 1;
  localparam int unsigned CordicW = 32;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned TagW = ChanW + ToneW;

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic                   close_valid_q;
  logic        [TagW-1:0] close_tag_q;
  logic signed [AccW-1:0] close_re_q;
  logic signed [AccW-1:0] close_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_q <= 1'b0;
    end else begin
      close_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    close_tag_q <= {chan_i, tone_i};
    close_re_q  <= re_i;
    close_im_q  <= im_i;
  end

  // ===========================================================================
  // Block normalization
  // ===========================================================================

  // The CORDIC takes at most 32-bit operands, so both sums are shifted right
  // by a common amount and the magnitude is shifted back afterwards.
  logic        [   AccW-1:0] bound;
  logic        [ ShiftW-1:0] shift;
  logic                      norm_valid_q;
  logic        [   TagW-1:0] norm_tag_q;
  logic        [ ShiftW-1:0] norm_shift_q;
  logic signed [   AccW-1:0] norm_re_q;
  logic signed [   AccW-1:0] norm_im_q;
  logic                      cordic_in_valid_q;
  logic        [   TagW-1:0] cordic_in_tag_q;
  logic        [ ShiftW-1:0] cordic_in_shift_q;
  logic signed [CordicW-1:0] cordic_in_re_q;
  logic signed [CordicW-1:0] cordic_in_im_q;
  logic signed [   AccW-1:0] shifted_re;
  logic signed [   AccW-1:0] shifted_im;
  logic                      unused_shifted;

  assign bound = (close_re_q ^ {AccW{close_re_q[AccW-1]}}) | (close_im_q ^ {AccW{close_im_q[AccW-1]}});

  always_comb begin
    shift = '0;
    for (int b = CordicW - 1; b < AccW - 1; b++) begin
      if (bound[b]) begin
        shift = ShiftW'(b - CordicW + 2);
      end
    end
  end

  assign shifted_re     = norm_re_q >>> norm_shift_q;
  assign shifted_im     = norm_im_q >>> norm_shift_q;
  assign unused_shifted = ^{shifted_re[AccW-1:CordicW], shifted_im[AccW-1:CordicW]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q      <= 1'b0;
      cordic_in_valid_q <= 1'b0;
    end else begin
      norm_valid_q      <= close_valid_q;
      cordic_in_valid_q <= norm_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    norm_tag_q        <= close_tag_q;
    norm_shift_q      <= shift;
    norm_re_q         <= close_re_q;
    norm_im_q         <= close_im_q;
    cordic_in_tag_q   <= norm_tag_q;
    cordic_in_shift_q <= norm_shift_q;
    cordic_in_re_q    <= shifted_re[CordicW-1:0];
    cordic_in_im_q    <= shifted_im[CordicW-1:0];
  end

  // ===========================================================================
  // Angle and magnitude
  // ===========================================================================

  logic                              cordic_valid;
  logic [     CordicW:0]             cordic_mag;
  logic [TonePhaseW-1:0]             cordic_angle;
  logic [ CordicLat-1:0][  TagW-1:0] cordic_tag_q;
  logic [ CordicLat-1:0][ShiftW-1:0] cordic_shift_q;
  logic [      TagW-1:0]             out_tag;
  logic [     ChanW-1:0]             out_chan;
  logic [     ToneW-1:0]             out_tone;
  logic [        AccW:0]             out_mag;

  tg_cordic #(
      .InW(CordicW)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cordic_in_valid_q),
      .x_i    (cordic_in_re_q),
      .y_i    (cordic_in_im_q),
      .valid_o(cordic_valid),
      .mag_o  (cordic_mag),
      .angle_o(cordic_angle)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cordic_tag_q   <= '0;
      cordic_shift_q <= '0;
    end else begin
      cordic_tag_q   <= {cordic_tag_q[CordicLat-2:0], cordic_in_tag_q};
      cordic_shift_q <= {cordic_shift_q[CordicLat-2:0], cordic_in_shift_q};
    end
  end

  assign out_tag  = cordic_tag_q[CordicLat-1];
  assign out_chan = out_tag[TagW-1:ToneW];
  assign out_tone = out_tag[ToneW-1:0];
  assign out_mag  = (AccW + 1)'(cordic_mag) << cordic_shift_q[CordicLat-1];

  // ===========================================================================
  // Tag alignment with the divider
  // ===========================================================================

  logic [DivLat:1][TagW-1:0] tag_q;

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[DivLat-1:1], out_tag};
  end

  assign angle_valid_o = cordic_valid;
  assign angle_chan_o  = out_chan;
  assign angle_tone_o  = out_tone;
  assign angle_o       = cordic_angle;

  // ===========================================================================
  // Amplitude
  // ===========================================================================

  tg_rng_div #(
      .NumW (NumW),
      .DenW (LenW),
      .QuotW(AmpW)
  ) u_div (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cordic_valid),
      .num_i  ({out_mag, 1'b0}),
      .den_i  (len_i[out_chan]),
      .valid_o(valid_o),
      .quot_o (amp_o)
  );

  assign chan_o = tag_q[DivLat][TagW-1:ToneW];
  assign tone_o = tag_q[DivLat][ToneW-1:0];

  `TG_ASSERT_KNOWN(a_valid_known, valid_o)
  `TG_ASSERT_IMPL(a_tone_in_range, valid_i, tone_i < ToneW'(NumTone))

endmodule
