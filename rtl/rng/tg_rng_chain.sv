// -----------------------------------------------------------------------------
// tg_rng_chain.sv : serial range ambiguity resolution
// -----------------------------------------------------------------------------

module tg_rng_chain
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                                 valid_i,
    input logic      [  ChanW-1:0]                              chan_i,
    input logic      [NumChan-1:0][NumTone-1:0][TonePhaseW-1:0] psi_i,
    input logic      [NumChan-1:0][NumTone-1:0]                 present_i,
    input tone_cfg_t [NumChan-1:0]                              cfg_i,

    output logic              busy_o,
    output logic              valid_o,
    output logic [ ChanW-1:0] chan_o,
    output logic              ambiguous_o,
    output logic [RangeW-1:0] range_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned NumStep = NumTone;
  localparam int unsigned StepW = $clog2(NumStep);
  localparam int unsigned RatioW = 8;
  localparam int unsigned PartW = 16;
  localparam int unsigned NumPart = RangeW / PartW;
  localparam int unsigned MulLat = 2;
  localparam int unsigned ProdW = PartW + RatioW + 2;
  localparam int unsigned IntW = RangeW - TonePhaseW;
  localparam int unsigned CycW = 3;

  // cycles within a step
  localparam logic [CycW-1:0] CycPhase = 3'd0;
  localparam logic [CycW-1:0] CycPhi = 3'd1;
  localparam logic [CycW-1:0] CycFirst = CycW'(MulLat);
  localparam logic [CycW-1:0] CycLastPart = CycW'(MulLat + NumPart - 1);
  localparam logic [CycW-1:0] CycResid = CycLastPart + 3'd1;
  localparam logic [CycW-1:0] CycUpdate = CycResid + 3'd1;
  localparam logic [CycW-1:0] CycCheck = CycUpdate + 3'd1;

  typedef struct packed {
    logic [NumTone-1:0]      chain_en;
    amb_step_t [NumTone-1:0] chain;
    logic [15:0]             consist_thr;
  } chain_cfg_t;

  function automatic logic [TonePhaseW-1:0] pick(logic [ToneW-1:0] tone,
                                                 logic [NumTone-1:0][TonePhaseW-1:0] psi);
    logic [TonePhaseW-1:0] value;
    value = '0;
    for (int k = 0; k < NumTone; k++) begin
      if (tone == ToneW'(k)) begin
        value = psi[k];
      end
    end
    return value;
  endfunction

  function automatic logic tone_ok(logic [ToneW-1:0] tone, logic [NumTone-1:0] present);
    logic ok;
    ok = 1'b0;
    for (int k = 0; k < NumTone; k++) begin
      if (tone == ToneW'(k)) begin
        ok = present[k];
      end
    end
    return ok;
  endfunction

  // ===========================================================================
  // Sequencer and settings copy
  // ===========================================================================

  // A commit can land while a channel is in the chain, so the settings are
  // copied at entry and every step reads the copy.
  chain_cfg_t                          snap_q;
  logic                                busy_q;
  logic       [  ChanW-1:0]            chan_q;
  logic       [  StepW-1:0]            step_q;
  logic       [   CycW-1:0]            cyc_q;
  logic                                step_end;
  logic                                last;

  // The channel register is copied once per tone and once for the presence
  // flags, and the flow keeps the copies apart, so none drives more than one
  // tone's phase select.
  logic       [NumTone-1:0][ChanW-1:0] chan_psi_q;
  logic       [  ChanW-1:0]            chan_present_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_psi_q     <= '0;
      chan_present_q <= '0;
    end else if (valid_i) begin
      chan_psi_q     <= {NumTone{chan_i}};
      chan_present_q <= chan_i;
    end
  end

  assign step_end = busy_q && (cyc_q == CycCheck);
  assign last     = step_end && (step_q == StepW'(NumStep - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
      busy_q <= 1'b0;
      chan_q <= '0;
      step_q <= '0;
      cyc_q  <= '0;
    end else if (valid_i) begin
      snap_q <= '{
          chain_en: cfg_i[chan_i].chain_en,
          chain: cfg_i[chan_i].chain,
          consist_thr: cfg_i[chan_i].consist_thr
      };
      busy_q <= 1'b1;
      chan_q <= chan_i;
      step_q <= '0;
      cyc_q <= '0;
    end else if (last) begin
      busy_q <= 1'b0;
    end else if (step_end) begin
      step_q <= step_q + StepW'(1);
      cyc_q  <= '0;
    end else if (busy_q) begin
      cyc_q <= cyc_q + CycW'(1);
    end
  end

  // ===========================================================================
  // Step fields and effective phase
  // ===========================================================================

  amb_step_t                               step;
  logic                                    active;
  logic      [NumTone-1:0][TonePhaseW-1:0] psi_chan;
  logic      [NumTone-1:0]                 present_chan;

  for (genvar k = 0; k < NumTone; k++) begin : g_pick
    assign psi_chan[k]     = psi_i[chan_psi_q[k]][k];
    assign present_chan[k] = present_i[chan_present_q][k];
  end

  logic [TonePhaseW-1:0] phase_a_q;
  logic [TonePhaseW-1:0] phase_b_q;
  logic [TonePhaseW-1:0] phi_q;

  assign step   = snap_q.chain[step_q];
  assign active = snap_q.chain_en[step_q] && step.enable;

  always_ff @(posedge clk_i) begin
    if (cyc_q == CycPhase) begin
      phase_a_q <= pick(step.tone_a, psi_chan);
      phase_b_q <= step.diff ? pick(step.tone_b, psi_chan) : '0;
    end
    if (cyc_q == CycPhi) begin
      phi_q <= phase_a_q - phase_b_q;
    end
  end

  // ===========================================================================
  // Coarse estimate, ratio times the resolved phase
  // ===========================================================================

  // The product is taken modulo 2^48 in three 16-bit parts on one multiplier.
  // An inactive step multiplies by one, which passes the estimate unchanged.
  logic                     started_q;
  logic                     bad_q;
  logic        [RangeW-1:0] resolved_q;
  logic        [RatioW-1:0] factor;
  logic        [ PartW-1:0] part;
  logic signed [ ProdW-1:0] prod;
  logic        [RangeW-1:0] coarse_q;
  logic        [RangeW-1:0] part_sum;
  logic                     unused_prod;

  assign factor = active ? step.ratio : RatioW'(1);

  always_comb begin
    part = resolved_q[PartW-1:0];
    for (int p = 1; p < NumPart; p++) begin
      if (cyc_q == CycW'(p)) begin
        part = resolved_q[p*PartW+:PartW];
      end
    end
  end

  tg_mul #(
      .AW    (PartW + 1),
      .BW    (RatioW + 1),
      .Stages(MulLat)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  ({1'b0, part}),
      .b_i  ({1'b0, factor}),
      .p_o  (prod)
  );

  assign unused_prod = prod[ProdW-1];

  always_comb begin
    part_sum = coarse_q + RangeW'(prod[ProdW-2:0]);
    for (int p = 1; p < NumPart; p++) begin
      if (cyc_q == CycFirst + CycW'(p)) begin
        part_sum = coarse_q + (RangeW'(prod[ProdW-2:0]) << (p * PartW));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cyc_q == CycFirst) begin
      coarse_q <= RangeW'(prod[ProdW-2:0]);
    end else if (cyc_q > CycFirst && cyc_q <= CycLastPart) begin
      coarse_q <= part_sum;
    end
  end

  // ===========================================================================
  // Residual and update
  // ===========================================================================

  logic signed [TonePhaseW-1:0] resid_q;
  logic        [TonePhaseW-1:0] resid_abs_q;
  logic                         check_q;
  logic                         no_ratio_q;

  always_ff @(posedge clk_i) begin
    if (cyc_q == CycResid) begin
      resid_q <= coarse_q[TonePhaseW-1:0] - phi_q;
    end
    if (cyc_q == CycUpdate) begin
      resid_abs_q <= resid_q[TonePhaseW-1] ? -resid_q : resid_q;
      check_q     <= active && started_q;
      no_ratio_q  <= (step.ratio == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      bad_q      <= 1'b0;
      resolved_q <= '0;
    end else if (valid_i) begin
      started_q  <= 1'b0;
      bad_q      <= 1'b0;
      resolved_q <= '0;
    end else if (busy_q && cyc_q == CycUpdate) begin
      if (!active) begin
        resolved_q <= coarse_q;
      end else if (!started_q) begin
        started_q  <= 1'b1;
        resolved_q <= {IntW'(0), phi_q};
      end else begin
        resolved_q <= coarse_q - RangeW'(resid_q);
      end
    end else if (busy_q && cyc_q == CycCheck) begin
      if (check_q && ((resid_abs_q > {snap_q.consist_thr, 16'd0}) || no_ratio_q)) begin
        bad_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  // Tone presence is read after the last step, when every amplitude of the
  // channel is known.
  logic              absent;
  logic              ambiguous;
  logic              valid_q;
  logic [ ChanW-1:0] chan_out_q;
  logic              ambiguous_q;
  logic [RangeW-1:0] range_q;

  always_comb begin
    absent = 1'b0;
    for (int i = 0; i < NumStep; i++) begin
      if (snap_q.chain_en[i] && snap_q.chain[i].enable && (!tone_ok(
              snap_q.chain[i].tone_a, present_chan
          ) || (snap_q.chain[i].diff && !tone_ok(
              snap_q.chain[i].tone_b, present_chan
          )))) begin
        absent = 1'b1;
      end
    end
  end

  // the last check may still set bad in this cycle
  assign ambiguous = bad_q || absent || !started_q;

  logic last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 1'b0;
    end else begin
      last_q <= last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= 1'b0;
      chan_out_q  <= '0;
      ambiguous_q <= 1'b0;
      range_q     <= '0;
    end else begin
      valid_q <= last_q;
      if (last_q) begin
        chan_out_q  <= chan_q;
        ambiguous_q <= ambiguous;
        range_q     <= ambiguous ? '0 : resolved_q;
      end
    end
  end

  assign busy_o      = busy_q || last_q;
  assign valid_o     = valid_q;
  assign chan_o      = chan_out_q;
  assign ambiguous_o = ambiguous_q;
  assign range_o     = range_q;

  `TG_ASSERT_INIT(a_parts_cover_range, NumPart * PartW == RangeW)
  `TG_ASSERT_INIT(a_step_fits, CycCheck > CycLastPart)
  `TG_ASSERT_IMPL(a_enter_when_free, valid_i, !busy_o)
  `TG_ASSERT_IMPL(a_no_range_when_ambiguous, valid_o && ambiguous_o, range_o == '0)
  `TG_ASSERT_IMPL(a_chan_copies, busy_q,
                  (chan_psi_q == {NumTone{chan_q}}) && (chan_present_q == chan_q))

endmodule
