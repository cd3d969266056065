// -----------------------------------------------------------------------------
// tg_sup_chan_slip.sv : cycle slip detector of one channel
// -----------------------------------------------------------------------------

module tg_sup_chan_slip
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic               enable_i,
    input logic               tick_i,
    input logic               track_i,
    input logic               commit_i,
    input mod_e               modulation_i,
    input logic signed [15:0] phase_dev_i,
    input logic               phase_lock_i,

    output logic        slip_o,
    output logic        positive_o,
    output logic [15:0] slips_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Thresholds
  // ===========================================================================

  logic [15:0] threshold;
  logic [15:0] rearm;

  // a slip is one cycle in PM and 1/P cycle in COSTAS, detected at half that
  always_comb begin
    unique case (modulation_i)
      ModPm: begin
        threshold = 16'd2048;
        rearm     = 16'd1024;
      end
      ModQpsk: begin
        threshold = 16'd512;
        rearm     = 16'd256;
      end
      default: begin
        threshold = 16'd1024;
        rearm     = 16'd512;
      end
    endcase
  end

  // ===========================================================================
  // Detector
  // ===========================================================================

  logic [15:0] magnitude;
  logic        armed_d;
  logic        armed_q;
  logic [15:0] slips_q;

  assign magnitude = phase_dev_i[15] ? 16'(-phase_dev_i) : phase_dev_i;

  // Disarmed outside TRACK, so TRACK starts disarmed. A commit disarms it as
  // well, because under a Doppler rate phase_dev holds a standing deviation
  // (about 0.4 cycles at 10 kHz/s) that lies below the old threshold but can
  // lie above the new one.
  always_comb begin
    armed_d = armed_q;
    slip_o  = 1'b0;
    if (!track_i) begin
      armed_d = 1'b0;
    end else if (tick_i) begin
      if (magnitude < rearm) begin
        armed_d = 1'b1;
      end else if (armed_q && magnitude >= threshold && phase_lock_i) begin
        armed_d = 1'b0;
        slip_o  = 1'b1;
      end
    end
    if (commit_i) begin
      armed_d = 1'b0;
      slip_o  = 1'b0;
    end
  end

  assign positive_o = !phase_dev_i[15];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (!enable_i) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= armed_d;
    end
  end

  // kept through a soft reset, cleared only by reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slips_q <= '0;
    end else if (enable_i && slip_o && slips_q != '1) begin
      slips_q <= slips_q + 1'b1;
    end
  end

  assign slips_o = slips_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_slip_in_track, !slip_o || (track_i && tick_i && armed_q))
  `TG_ASSERT(a_disarmed_after_slip, !slip_o || !armed_d)
  `TG_ASSERT(a_commit_disarms, !(enable_i && commit_i) || !armed_d)

endmodule
