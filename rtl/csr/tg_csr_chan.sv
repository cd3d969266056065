// -----------------------------------------------------------------------------
// tg_csr_chan.sv : one channel's shadow set, active set and commit
// -----------------------------------------------------------------------------

module tg_csr_chan
  import tg_pkg::*;
  import tg_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [SetWordW-1:0] word_i,
    input logic [    RegW-1:0] wdata_i,
    input logic [    RegW-1:0] wmask_i,
    input logic                write_i,
    input logic                commit_i,
    input logic                tick_i,

    output logic      [RegW-1:0] shadow_rdata_o,
    output logic      [RegW-1:0] active_rdata_o,
    output logic                 pending_o,
    output chan_cfg_t            cfg_o
);

  `include "tg_assert.svh"

  chan_cfg_t shadow_q;
  chan_cfg_t shadow_d;
  chan_cfg_t active_q;
  logic      pending_q;
  logic      pending_d;
  logic      apply;
  logic      renewed;
  chan_cfg_t applied;

  // ===========================================================================
  // Shadow set
  // ===========================================================================

  assign shadow_rdata_o = set_read(shadow_q, word_i);
  assign active_rdata_o = set_read(active_q, word_i);

  always_comb begin
    shadow_d = shadow_q;
    if (write_i) begin
      shadow_d = set_write(shadow_q, word_i, (shadow_rdata_o & ~wmask_i) | (wdata_i & wmask_i));
    end
  end

  // ===========================================================================
  // Commit
  // ===========================================================================

  // A disabled channel is held in soft reset, so its commit does not wait
  // for a loop tick that the channel may never see.
  assign apply = pending_q && (tick_i || !active_q.enable);

  always_comb begin
    pending_d = pending_q;
    if (apply) begin
      pending_d = 1'b0;
    end
    if (commit_i) begin
      pending_d = 1'b1;
    end
  end

  // Setting generation
  // Work that a unit started for one setting carries its generation, and the
  // unit drops it once the generation moves on. Changes of the loop, demodulator
  // and acquisition parameters keep the generation, because work for the
  // previous values stays valid.
  assign renewed = shadow_q.enable != active_q.enable
                || shadow_q.modulation != active_q.modulation
                || shadow_q.nominal != active_q.nominal
                || shadow_q.tone.enable != active_q.tone.enable
                || shadow_q.tone.freq != active_q.tone.freq
                || shadow_q.tone.index != active_q.tone.index;

  always_comb begin
    applied     = shadow_q;
    applied.gen = active_q.gen + GenW'(renewed);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q  <= ChanReset;
      active_q  <= ChanReset;
      pending_q <= 1'b0;
    end else begin
      shadow_q  <= shadow_d;
      pending_q <= pending_d;
      if (apply) begin
        active_q <= applied;
      end
    end
  end

  assign pending_o = pending_q;
  assign cfg_o     = active_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(a_no_write_pending, pending_q, !write_i)
  `TG_ASSERT_IMPL(a_no_commit_pending, pending_q, !commit_i)
  `TG_ASSERT_IMPL(a_no_write_with_commit, commit_i, !write_i)
  `TG_ASSERT_STABLE(a_shadow_frozen, pending_q, shadow_q)
  `TG_ASSERT_NEXT(a_apply_copies, apply, cfg_o == $past(applied))
  `TG_ASSERT_NEXT(a_gen_steps, apply, cfg_o.gen == $past(active_q.gen) + GenW'($past(renewed)))
  `TG_ASSERT_NEXT(a_active_held, !apply, $stable(active_q))
  `TG_COVER(c_apply_on_tick, apply && tick_i && active_q.enable)

endmodule
