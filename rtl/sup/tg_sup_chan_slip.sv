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
    input logic               seed_i,
    input loop_bw_e           bw_i,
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
  // Smoother settling
  // ===========================================================================

  localparam int unsigned SettleW = 18;

  // 2^(a+3) ticks after a load or restore, with a the smoother shift of the
  // applied bandwidth, four time constants of the smoother's double pole
  logic [SettleW-1:0] settle_limit;

  always_comb begin
    unique case (bw_i)
      Bw10:    settle_limit = SettleW'(1) << 17;
      Bw30:    settle_limit = SettleW'(1) << 16;
      Bw100:   settle_limit = SettleW'(1) << 14;
      Bw300:   settle_limit = SettleW'(1) << 13;
      Bw1000:  settle_limit = SettleW'(1) << 11;
      default: settle_limit = SettleW'(1) << 10;
    endcase
  end

  logic [SettleW-1:0] settle_q;
  logic               settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (!enable_i) begin
      settle_q <= '0;
    end else if (tick_i && seed_i) begin
      settle_q <= '0;
    end else if (tick_i && settle_q != '1) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = settle_q >= settle_limit;

  // ===========================================================================
  // Detector
  // ===========================================================================

  logic [15:0] magnitude;
  logic        below;
  logic        armed_d;
  logic        armed_q;
  logic        primed_d;
  logic        primed_q;
  logic        handover_d;
  logic        handover_q;
  logic [15:0] slips_q;

  assign magnitude = phase_dev_i[15] ? 16'(-phase_dev_i) : phase_dev_i;
  assign below     = magnitude < threshold;

  // A handover (TRACK entry or commit) arms the detector only once the
  // smoother has settled, because a load with the wrong rate leaves a
  // deviation that can rise through the new threshold. A deviation present at
  // the arm is never counted, since a slip needs abs(phase_dev) to have been
  // below the threshold since the arm. After a slip the detector rearms below
  // the rearm level as before.
  always_comb begin
    armed_d    = armed_q;
    primed_d   = primed_q;
    handover_d = handover_q;
    slip_o     = 1'b0;
    if (!track_i) begin
      armed_d    = 1'b0;
      primed_d   = 1'b0;
      handover_d = 1'b1;
    end else if (tick_i) begin
      if (!armed_q) begin
        if (settled && (handover_q || magnitude < rearm)) begin
          armed_d    = 1'b1;
          primed_d   = below;
          handover_d = 1'b0;
        end
      end else if (!primed_q) begin
        primed_d = below;
      end else if (magnitude >= threshold && phase_lock_i) begin
        armed_d  = 1'b0;
        primed_d = 1'b0;
        slip_o   = 1'b1;
      end
    end
    if (commit_i) begin
      armed_d    = 1'b0;
      primed_d   = 1'b0;
      handover_d = 1'b1;
      slip_o     = 1'b0;
    end
  end

  assign positive_o = !phase_dev_i[15];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= 1'b0;
      primed_q   <= 1'b0;
      handover_q <= 1'b1;
    end else if (!enable_i) begin
      armed_q    <= 1'b0;
      primed_q   <= 1'b0;
      handover_q <= 1'b1;
    end else begin
      armed_q    <= armed_d;
      primed_q   <= primed_d;
      handover_q <= handover_d;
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

  `TG_ASSERT(a_slip_in_track, !slip_o || (track_i && tick_i && armed_q && primed_q))
  `TG_ASSERT(a_disarmed_after_slip, !slip_o || !armed_d)
  `TG_ASSERT(a_commit_disarms, !(enable_i && commit_i) || !armed_d)
  `TG_ASSERT(a_primed_when_armed, !primed_q || armed_q)
  `TG_ASSERT(a_armed_when_settled, !armed_d || armed_q || settled)

endmodule
