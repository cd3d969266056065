// -----------------------------------------------------------------------------
// tg_rng_ref.sv : uplink tone reference phase at each epoch
// -----------------------------------------------------------------------------

module tg_rng_ref
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t [NumChan-1:0] cfg_i,
    input logic      [  TimeW-1:0] epoch_time_i,

    output logic                  valid_o,
    output logic [     ChanW-1:0] chan_o,
    output logic [     ToneW-1:0] tone_o,
    output logic [TonePhaseW-1:0] ref_o,
    output logic                  busy_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned MulLat = 4;
  localparam int unsigned OperW = RefFreqW + 1;
  localparam int unsigned ProdW = 2 * OperW;

  // ===========================================================================
  // Sequencer over channel and tone
  // ===========================================================================

  logic [TimeW-1:0] epoch_prev_q;
  logic             start;
  logic             issue_q;
  logic [ChanW-1:0] chan_q;
  logic [ToneW-1:0] tone_q;
  logic             last_pair;

  assign start     = (epoch_time_i != epoch_prev_q);
  assign last_pair = (chan_q == ChanW'(NumChan - 1)) && (tone_q == ToneW'(NumTone - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_prev_q <= '0;
      issue_q      <= 1'b0;
      chan_q       <= '0;
      tone_q       <= '0;
    end else begin
      epoch_prev_q <= epoch_time_i;
      if (start) begin
        issue_q <= 1'b1;
        chan_q  <= '0;
        tone_q  <= '0;
      end else if (issue_q) begin
        if (last_pair) begin
          issue_q <= 1'b0;
        end
        if (tone_q == ToneW'(NumTone - 1)) begin
          tone_q <= '0;
          chan_q <= chan_q + ChanW'(1);
        end else begin
          tone_q <= tone_q + ToneW'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Phase advance since the reference time
  // ===========================================================================

  logic        [RefFreqW-1:0]            elapsed_q;
  logic        [RefFreqW-1:0]            freq_q;
  logic signed [   ProdW-1:0]            prod;
  logic        [    MulLat:0]            valid_pipe_q;
  logic        [    MulLat:0][ChanW-1:0] chan_pipe_q;
  logic        [    MulLat:0][ToneW-1:0] tone_pipe_q;
  logic        [   ChanW-1:0]            write_chan;
  logic        [   ToneW-1:0]            write_tone;
  logic                                  unused_prod;

  always_ff @(posedge clk_i) begin
    elapsed_q <= epoch_time_i[RefFreqW-1:0] - cfg_i[chan_q].tone.ref_time[RefFreqW-1:0];
    freq_q    <= cfg_i[chan_q].tone.ref_freq[tone_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
      chan_pipe_q  <= '0;
      tone_pipe_q  <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[MulLat-1:0], issue_q && !start};
      chan_pipe_q  <= {chan_pipe_q[MulLat-1:0], chan_q};
      tone_pipe_q  <= {tone_pipe_q[MulLat-1:0], tone_q};
    end
  end

  tg_mul #(
      .AW    (OperW),
      .BW    (OperW),
      .Stages(MulLat)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  ({1'b0, elapsed_q}),
      .b_i  ({1'b0, freq_q}),
      .p_o  (prod)
  );

  assign write_chan  = chan_pipe_q[MulLat];
  assign write_tone  = tone_pipe_q[MulLat];
  assign unused_prod = ^{prod[ProdW-1:RefFreqW], prod[RefFreqW-TonePhaseW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      chan_o  <= '0;
      tone_o  <= '0;
    end else begin
      valid_o <= valid_pipe_q[MulLat];
      chan_o  <= write_chan;
      tone_o  <= write_tone;
    end
  end

  always_ff @(posedge clk_i) begin
    ref_o <= cfg_i[write_chan].tone.ref_phase[write_tone] + prod[RefFreqW-1-:TonePhaseW];
  end

  assign busy_o = issue_q || (|valid_pipe_q) || valid_o;

  `TG_ASSERT(a_tone_in_range, tone_q < ToneW'(NumTone))
  `TG_ASSERT_IMPL(a_no_restart_while_busy, start, !busy_o)

endmodule
