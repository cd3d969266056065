// -----------------------------------------------------------------------------
// tg_rng_chain.sv : pipelined range ambiguity resolution
// -----------------------------------------------------------------------------

module tg_rng_chain
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                    valid_i,
    input logic      [  ChanW-1:0]                 chan_i,
    input logic      [NumTone-1:0][TonePhaseW-1:0] psi_i,
    input logic      [NumTone-1:0]                 present_i,
    input tone_cfg_t                               cfg_i,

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

  typedef struct packed {
    logic                               valid;
    logic [ChanW-1:0]                   chan;
    logic [NumStep-1:0]                 active;
    logic [NumStep-1:0][TonePhaseW-1:0] phi;
    logic [NumStep-1:0][RatioW-1:0]     ratio;
    logic [15:0]                        thr;
    logic                               started;
    logic                               bad;
    logic [RangeW-1:0]                  resolved;
  } chain_t;

  // ===========================================================================
  // Effective phases
  // ===========================================================================

  chain_t             entry;
  chain_t [NumStep:0] stage;
  logic               unused_cfg;

  // tone levels and uplink fields are read by the lanes and the reference
  assign unused_cfg = ^{cfg_i.enable, cfg_i.freq, cfg_i.index, cfg_i.aid, cfg_i.amp_thr,
                        cfg_i.ref_freq, cfg_i.ref_phase, cfg_i.ref_time};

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

  always_comb begin
    entry       = '0;
    entry.valid = valid_i;
    entry.chan  = chan_i;
    entry.thr   = cfg_i.consist_thr;
    for (int i = 0; i < NumStep; i++) begin
      entry.active[i] = cfg_i.chain_en[i] && cfg_i.chain[i].enable;
      entry.ratio[i]  = cfg_i.chain[i].ratio;
      if (cfg_i.chain[i].diff) begin
        entry.phi[i] = pick(cfg_i.chain[i].tone_a, psi_i) - pick(cfg_i.chain[i].tone_b, psi_i);
      end else begin
        entry.phi[i] = pick(cfg_i.chain[i].tone_a, psi_i);
      end
      if (entry.active[i] && (!tone_ok(
              cfg_i.chain[i].tone_a, present_i
          ) || (cfg_i.chain[i].diff && !tone_ok(
              cfg_i.chain[i].tone_b, present_i
          )))) begin
        entry.bad = 1'b1;
      end
    end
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
    chain_t      [      MulLat:1] hold_q;
    logic signed [     ProdW-1:0] prod;
    logic        [    RangeW-1:0] coarse;
    logic        [    RangeW-1:0] diff;
    logic signed [TonePhaseW-1:0] resid;
    logic        [TonePhaseW-1:0] resid_abs;
    logic                         inconsistent;
    chain_t                       held;
    chain_t                       next;
    logic                         unused_prod;

    tg_mul #(
        .AW    (RangeW + 1),
        .BW    (RatioW + 1),
        .Stages(MulLat)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  ({1'b0, stage[i].resolved}),
        .b_i  ({1'b0, stage[i].ratio[i]}),
        .p_o  (prod)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q <= '0;
      end else begin
        hold_q <= {hold_q[MulLat-1:1], stage[i]};
      end
    end

    assign held         = hold_q[MulLat];
    assign coarse       = prod[RangeW-1:0];
    assign diff         = coarse - {IntW'(0), held.phi[i]};
    assign resid        = diff[TonePhaseW-1:0];
    assign resid_abs    = resid[TonePhaseW-1] ? -resid : resid;
    assign inconsistent = resid_abs > {held.thr, 16'd0};
    assign unused_prod  = ^{prod[ProdW-1:RangeW], diff[RangeW-1:TonePhaseW]};

    always_comb begin
      next = held;
      if (held.active[i]) begin
        if (!held.started) begin
          next.started  = 1'b1;
          next.resolved = {IntW'(0), held.phi[i]};
        end else begin
          next.resolved = coarse - RangeW'(resid);
          if (inconsistent || (held.ratio[i] == '0)) begin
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

  chain_t              last;
  logic                ambiguous_q;
  logic                valid_q;
  logic   [ ChanW-1:0] chan_q;
  logic   [RangeW-1:0] range_q;
  logic                unused_last;

  assign last        = stage[NumStep];
  assign unused_last = ^{last.active, last.phi, last.ratio, last.thr};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= 1'b0;
      chan_q      <= '0;
      ambiguous_q <= 1'b0;
      range_q     <= '0;
    end else begin
      valid_q     <= last.valid;
      chan_q      <= last.chan;
      ambiguous_q <= last.bad || !last.started;
      range_q     <= (last.bad || !last.started) ? '0 : last.resolved;
    end
  end

  assign valid_o     = valid_q;
  assign chan_o      = chan_q;
  assign ambiguous_o = ambiguous_q;
  assign range_o     = range_q;

  `TG_ASSERT_IMPL(a_no_range_when_ambiguous, valid_o && ambiguous_o, range_o == '0)

endmodule
