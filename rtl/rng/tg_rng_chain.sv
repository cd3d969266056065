// -----------------------------------------------------------------------------
// tg_rng_chain.sv : pipelined range ambiguity resolution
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
  localparam int unsigned RatioW = 8;
  localparam int unsigned MulLat = 2;
  localparam int unsigned ProdW = RangeW + RatioW + 2;
  localparam int unsigned IntW = RangeW - TonePhaseW;

  // The tone phases and step fields stay in their held registers and are read
  // by each step, so only the running estimate travels down the pipeline.
  typedef struct packed {
    logic              valid;
    logic [ChanW-1:0]  chan;
    logic              started;
    logic              bad;
    logic [RangeW-1:0] resolved;
  } chain_t;

  typedef struct packed {
    logic             valid;
    logic [ChanW-1:0] chan;
    logic             started;
    logic             bad;
    logic             active;
    logic             no_ratio;
  } flow_t;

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
  // Settings snapshot
  // ===========================================================================

  typedef struct packed {
    logic [NumTone-1:0]      chain_en;
    amb_step_t [NumTone-1:0] chain;
    logic [15:0]             consist_thr;
  } chain_cfg_t;

  // A commit can land while a result is in the chain, so the settings are
  // taken once at entry and every step reads the copy.
  chain_cfg_t [NumChan-1:0] snap_q;

  for (genvar c = 0; c < NumChan; c++) begin : g_snap
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snap_q[c] <= '0;
      end else if (valid_i && chan_i == ChanW'(c)) begin
        snap_q[c] <= '{
            chain_en: cfg_i[c].chain_en,
            chain: cfg_i[c].chain,
            consist_thr: cfg_i[c].consist_thr
        };
      end
    end
  end

  // ===========================================================================
  // Entry
  // ===========================================================================

  chain_t             entry;
  chain_t [NumStep:0] stage;

  always_comb begin
    entry       = '0;
    entry.valid = valid_i;
    entry.chan  = chan_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage[0] <= '0;
    end else begin
      stage[0] <= entry;
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  for (genvar i = 0; i < NumStep; i++) begin : g_step
    amb_step_t                    step;
    logic                         active;
    flow_t                        flow;
    flow_t       [      MulLat:1] flow_q;
    logic        [    RatioW-1:0] factor;
    logic signed [     ProdW-1:0] prod;
    logic        [TonePhaseW-1:0] phase_a_q;
    logic        [TonePhaseW-1:0] phase_b_q;
    logic        [TonePhaseW-1:0] phi_q;
    logic        [    RangeW-1:0] coarse;
    logic        [    RangeW-1:0] diff;
    logic signed [TonePhaseW-1:0] resid;
    logic        [TonePhaseW-1:0] resid_abs;
    logic                         inconsistent;
    flow_t                        held;
    chain_t                       next;
    logic                         unused_prod;

    assign step   = snap_q[stage[i].chan].chain[i];
    assign active = snap_q[stage[i].chan].chain_en[i] && step.enable;

    // step fields
    always_comb begin
      flow          = '0;
      flow.valid    = stage[i].valid;
      flow.chan     = stage[i].chan;
      flow.started  = stage[i].started;
      flow.bad      = stage[i].bad;
      flow.active   = active;
      flow.no_ratio = (step.ratio == '0);
    end

    // An inactive step multiplies by one, which passes the estimate unchanged.
    assign factor = active ? step.ratio : RatioW'(1);

    tg_mul #(
        .AW    (RangeW + 1),
        .BW    (RatioW + 1),
        .Stages(MulLat)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  ({1'b0, stage[i].resolved}),
        .b_i  ({1'b0, factor}),
        .p_o  (prod)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flow_q <= '0;
      end else begin
        flow_q <= {flow_q[MulLat-1:1], flow};
      end
    end

    // effective phase
    always_ff @(posedge clk_i) begin
      phase_a_q <= pick(step.tone_a, psi_i[stage[i].chan]);
      phase_b_q <= step.diff ? pick(step.tone_b, psi_i[stage[i].chan]) : '0;
      phi_q     <= phase_a_q - phase_b_q;
    end

    assign held         = flow_q[MulLat];
    assign coarse       = prod[RangeW-1:0];
    assign diff         = coarse - {IntW'(0), phi_q};
    assign resid        = diff[TonePhaseW-1:0];
    assign resid_abs    = resid[TonePhaseW-1] ? -resid : resid;
    assign inconsistent = resid_abs > {snap_q[held.chan].consist_thr, 16'd0};
    assign unused_prod  = ^{prod[ProdW-1:RangeW], diff[RangeW-1:TonePhaseW]};

    always_comb begin
      next          = '0;
      next.valid    = held.valid;
      next.chan     = held.chan;
      next.started  = held.started;
      next.bad      = held.bad;
      next.resolved = coarse;
      if (held.active) begin
        if (!held.started) begin
          next.started  = 1'b1;
          next.resolved = {IntW'(0), phi_q};
        end else begin
          next.resolved = coarse - RangeW'(resid);
          if (inconsistent || held.no_ratio) begin
            next.bad = 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage[i+1] <= '0;
      end else begin
        stage[i+1] <= next;
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  // Tone presence is checked last, because the amplitude of a tone 4 sum
  // that waited for the polar unit is known only a few cycles before the end.
  chain_t                  last;
  amb_step_t [NumStep-1:0] last_step;
  logic      [NumStep-1:0] last_en;
  logic                    absent;
  logic                    ambiguous;
  logic                    ambiguous_q;
  logic                    valid_q;
  logic      [  ChanW-1:0] chan_q;
  logic      [ RangeW-1:0] range_q;

  assign last      = stage[NumStep];
  assign last_step = snap_q[last.chan].chain;
  assign last_en   = snap_q[last.chan].chain_en;

  always_comb begin
    absent = 1'b0;
    for (int i = 0; i < NumStep; i++) begin
      if (last_en[i] && last_step[i].enable && (!tone_ok(
              last_step[i].tone_a, present_i[last.chan]
          ) || (last_step[i].diff && !tone_ok(
              last_step[i].tone_b, present_i[last.chan]
          )))) begin
        absent = 1'b1;
      end
    end
  end

  assign ambiguous = last.bad || absent || !last.started;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= 1'b0;
      chan_q      <= '0;
      ambiguous_q <= 1'b0;
      range_q     <= '0;
    end else begin
      valid_q     <= last.valid;
      chan_q      <= last.chan;
      ambiguous_q <= ambiguous;
      range_q     <= ambiguous ? '0 : last.resolved;
    end
  end

  assign valid_o     = valid_q;
  assign chan_o      = chan_q;
  assign ambiguous_o = ambiguous_q;
  assign range_o     = range_q;

  `TG_ASSERT_IMPL(a_no_range_when_ambiguous, valid_o && ambiguous_o, range_o == '0)

endmodule
