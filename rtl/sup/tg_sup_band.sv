// -----------------------------------------------------------------------------
// tg_sup_band.sv : line-search sub-band sequence of one channel
// -----------------------------------------------------------------------------

module tg_sup_band
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // only the generation, the nominal word and the search fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input chan_cfg_t               cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input power_law_e              power_law_i,
    input logic                    search_i,
    input logic                    result_valid_i,
    input acq_kind_e               kind_i,
    // only the bin of the look's peak is used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic signed [FreqW-1:0] freq_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                       step_o,
    output logic signed [NcoFreqW-1:0] centre_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // bins of carrier offset, above the search_bins range
  localparam int unsigned OffW = 14;

  // half-width of a sub-band in carrier bins, 1536 / p
  localparam logic [OffW-1:0] HalfX2 = OffW'(768);
  localparam logic [OffW-1:0] HalfX4 = OffW'(384);

  localparam int unsigned BinShift = 22;  // one bin in NCO LSB

  // peak position in whole bins, from the result word (Q40.8)
  localparam int unsigned PeakShift = BinShift + 8;
  localparam int unsigned PeakW = FreqW - PeakShift;

  // agreement of successive peaks, 4 K bins
  localparam int unsigned AgreeBins = 4;

  // ===========================================================================
  // Sub-band geometry
  // ===========================================================================

  logic [OffW-1:0] half;
  logic [OffW-1:0] window;
  logic            stepping;
  logic [     2:0] last_look;

  assign half      = (power_law_i == PowerX4) ? HalfX4 : HalfX2;
  assign window    = OffW'(cfg_i.acq.search_bins);
  assign stepping  = power_law_i != PowerX1 && window > half;
  assign last_look = cfg_i.acq.m8 ? 3'd7 : 3'd3;

  // ===========================================================================
  // Present and next sub-band
  // ===========================================================================

  // Bands run 0, +1, -1, +2, -2 ... in units of 2 half, while the inner edge
  // of the band lies inside the search window, and then start again at 0.
  logic [     2:0] dwell_q;
  logic [OffW-1:0] mag_q;
  logic            neg_q;
  logic [OffW-1:0] next_mag_q;
  logic            next_neg_q;
  logic [     1:0] fresh_q;

  logic [OffW-1:0] next_mag_d;
  logic            next_neg_d;
  logic            advance;

  // a new setting generation starts the sequence again at sub-band 0
  logic [GenW-1:0] gen_q;
  logic            restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
    end else begin
      gen_q <= cfg_i.gen;
    end
  end

  assign restart = !search_i || cfg_i.gen != gen_q;

  always_comb begin
    next_mag_d = '0;
    next_neg_d = 1'b0;
    if (mag_q == '0) begin
      if (half < window) begin
        next_mag_d = {half[OffW-2:0], 1'b0};
      end
    end else if (!neg_q) begin
      next_mag_d = mag_q;
      next_neg_d = 1'b1;
    end else if (mag_q + half < window) begin
      next_mag_d = mag_q + {half[OffW-2:0], 1'b0};
    end
  end

  // A dwell is cut short at its second look or later when the peak has moved
  // from the previous look's by more than the Doppler rate allows. Noise
  // peaks seldom agree, while a line that passes the ratio test does. The
  // window of 8K bins is a power of two, so one subtraction modulo 2^PeakW
  // and a test of its upper bits decide, also across the wrap of the word.
  logic [PeakW-1:0] peak;
  logic [PeakW-1:0] peak_lo_q;
  logic [PeakW-1:0] agree_bins;
  logic [PeakW-1:0] window_mask;
  logic [PeakW-1:0] from_lo;
  logic             agree;

  assign peak        = freq_i[FreqW-1:PeakShift];
  assign agree_bins  = PeakW'(AgreeBins) << cfg_i.acq.k_log2;
  assign window_mask = {agree_bins[PeakW-2:0], 1'b0} - 1'b1;
  assign from_lo     = peak - peak_lo_q;
  assign agree       = (from_lo & ~window_mask) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_lo_q <= '0;
    end else if (result_valid_i && kind_i == AcqNone) begin
      peak_lo_q <= peak - agree_bins;
    end
  end

  assign step_o  = stepping && (dwell_q >= last_look || (dwell_q != '0 && !agree));
  assign advance = search_i && result_valid_i && kind_i == AcqNone && step_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dwell_q    <= '0;
      mag_q      <= '0;
      neg_q      <= 1'b0;
      next_mag_q <= '0;
      next_neg_q <= 1'b0;
      fresh_q    <= '0;
    end else begin
      next_mag_q <= next_mag_d;
      next_neg_q <= next_neg_d;

      if (restart) begin
        dwell_q <= '0;
        mag_q   <= '0;
        neg_q   <= 1'b0;
      end else if (advance) begin
        dwell_q <= '0;
        mag_q   <= next_mag_q;
        neg_q   <= next_neg_q;
      end else if (result_valid_i && kind_i == AcqRecentre) begin
        dwell_q <= '0;
      end else if (result_valid_i && kind_i == AcqNone && dwell_q < last_look) begin
        dwell_q <= dwell_q + 1'b1;
      end

      if (restart || advance) begin
        fresh_q <= 2'd2;
      end else if (fresh_q != '0) begin
        fresh_q <= fresh_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Centre word of the next sub-band
  // ===========================================================================

  logic signed [NcoFreqW-1:0] offset_word;
  logic signed [NcoFreqW-1:0] centre_q;

  assign offset_word = NcoFreqW'({next_mag_q, {BinShift{1'b0}}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centre_q <= '0;
    end else if (next_neg_q) begin
      centre_q <= cfg_i.nominal - offset_word;
    end else begin
      centre_q <= cfg_i.nominal + offset_word;
    end
  end

  assign centre_o = centre_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // the next centre settles two cycles after a band change, long before a result
  `TG_ASSERT(a_centre_settled, !(search_i && result_valid_i && fresh_q != '0))
  `TG_ASSERT(a_sign_of_band, !neg_q || mag_q != '0)
  `TG_ASSERT_KNOWN(a_step_known, step_o)

endmodule
