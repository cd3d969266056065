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

    output logic                  start_o,
    output logic                  valid_o,
    output logic [     ChanW-1:0] chan_o,
    output logic [     ToneW-1:0] tone_o,
    output logic [TonePhaseW-1:0] ref_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned DigitW = 16;
  localparam int unsigned NumPart = 6;
  localparam int unsigned PartW = $clog2(NumPart);
  localparam int unsigned OperW = 18;
  localparam int unsigned MulLat = 2;

  // Only digit pairs of weight below 2^48 enter the product modulo 2^48.
  typedef struct packed {
    logic [1:0] elapsed;
    logic [1:0] freq;
  } digit_t;

  localparam digit_t [NumPart-1:0] Order = '{
      '{elapsed: 2'd2, freq: 2'd0},
      '{elapsed: 2'd1, freq: 2'd1},
      '{elapsed: 2'd0, freq: 2'd2},
      '{elapsed: 2'd1, freq: 2'd0},
      '{elapsed: 2'd0, freq: 2'd1},
      '{elapsed: 2'd0, freq: 2'd0}
  };

  // ===========================================================================
  // Sequencer, tone by tone over the channels
  // ===========================================================================

  // Tone 0 of every channel comes first, because the polar unit finishes the
  // tones of a channel in index order.
  logic [TimeW-1:0] epoch_time_q;
  logic             start;
  logic             start_q;
  logic             run_q;
  logic [ChanW-1:0] chan_q;
  logic [ToneW-1:0] tone_q;
  logic [PartW-1:0] part_q;
  logic             pair_end;
  logic             last_pair;
  logic [ChanW-1:0] next_chan;
  logic [ToneW-1:0] next_tone;

  // A new epoch time is detected on entry, so the wide compare is not in front
  // of the operand select.
  assign start     = start_q;
  assign pair_end  = run_q && (part_q == PartW'(NumPart - 1));
  assign last_pair = (chan_q == ChanW'(NumChan - 1)) && (tone_q == ToneW'(NumTone - 1));
  assign next_chan = chan_q + ChanW'(1);
  assign next_tone = (chan_q == ChanW'(NumChan - 1)) ? tone_q + ToneW'(1) : tone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_time_q <= '0;
      start_q      <= 1'b0;
      run_q        <= 1'b0;
      chan_q       <= '0;
      tone_q       <= '0;
      part_q       <= '0;
    end else begin
      epoch_time_q <= epoch_time_i;
      start_q      <= epoch_time_i != epoch_time_q;
      if (start) begin
        run_q  <= 1'b1;
        chan_q <= '0;
        tone_q <= '0;
        part_q <= '0;
      end else if (pair_end) begin
        run_q  <= !last_pair;
        part_q <= '0;
        if (!last_pair) begin
          chan_q <= next_chan;
          tone_q <= next_tone;
        end
      end else if (run_q) begin
        part_q <= part_q + PartW'(1);
      end
    end
  end

  // ===========================================================================
  // Operands of the next pair
  // ===========================================================================

  logic [ChanW-1:0]    load_chan;
  logic [ToneW-1:0]    load_tone;
  logic [RefFreqW-1:0] elapsed_q;
  logic [RefFreqW-1:0] freq_q;
  logic [ChanW-1:0]    pair_chan_q;
  logic [ToneW-1:0]    pair_tone_q;

  assign load_chan = start ? '0 : next_chan;
  assign load_tone = start ? '0 : next_tone;

  // The reference time of the next load is picked from the port a cycle
  // ahead, for channel 0 when a new epoch time is entering and for the next
  // channel otherwise, so the subtraction starts at a register. The pick
  // sees the port in the same cycle that a register of every channel's time
  // would.
  logic [   ChanW-1:0] pick_chan;
  logic [RefFreqW-1:0] ref_pick_q;

  assign pick_chan = (epoch_time_i != epoch_time_q) ? '0 : next_chan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_pick_q <= '0;
    end else begin
      ref_pick_q <= cfg_i[pick_chan].tone.ref_time[RefFreqW-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (start || pair_end) begin
      elapsed_q   <= epoch_time_q[RefFreqW-1:0] - ref_pick_q;
      freq_q      <= cfg_i[load_chan].tone.ref_freq[load_tone];
      pair_chan_q <= load_chan;
      pair_tone_q <= load_tone;
    end
  end

  // ===========================================================================
  // Phase advance since the reference time, modulo 2^48
  // ===========================================================================

  digit_t                                digit;
  logic        [   OperW-1:0]            elapsed_digit;
  logic        [   OperW-1:0]            freq_digit;
  logic signed [ 2*OperW-1:0]            prod;
  logic        [    MulLat:1]            valid_pipe_q;
  logic        [    MulLat:1][PartW-1:0] part_pipe_q;
  logic        [    MulLat:1][ChanW-1:0] chan_pipe_q;
  logic        [    MulLat:1][ToneW-1:0] tone_pipe_q;
  logic        [   PartW-1:0]            sum_part;
  digit_t                                sum_digit;
  logic        [RefFreqW-1:0]            term;
  logic        [RefFreqW-1:0]            acc_q;
  logic                                  sum_done_q;
  logic        [   ChanW-1:0]            sum_chan_q;
  logic        [   ToneW-1:0]            sum_tone_q;
  logic                                  unused_prod;
  logic                                  busy;
  logic        [         2:0]            sum_weight;

  assign digit = Order[part_q];

  always_comb begin
    unique case (digit.elapsed)
      2'd0: elapsed_digit = OperW'(elapsed_q[DigitW-1:0]);
      2'd1: elapsed_digit = OperW'(elapsed_q[2*DigitW-1:DigitW]);
      default: elapsed_digit = OperW'(elapsed_q[3*DigitW-1:2*DigitW]);
    endcase
    unique case (digit.freq)
      2'd0: freq_digit = OperW'(freq_q[DigitW-1:0]);
      2'd1: freq_digit = OperW'(freq_q[2*DigitW-1:DigitW]);
      default: freq_digit = OperW'(freq_q[3*DigitW-1:2*DigitW]);
    endcase
  end

  tg_mul #(
      .AW    (OperW),
      .BW    (OperW),
      .Stages(MulLat)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  ($signed(elapsed_digit)),
      .b_i  ($signed(freq_digit)),
      .p_o  (prod)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
      part_pipe_q  <= '0;
      chan_pipe_q  <= '0;
      tone_pipe_q  <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[MulLat-1:1], run_q && !start};
      part_pipe_q  <= {part_pipe_q[MulLat-1:1], part_q};
      chan_pipe_q  <= {chan_pipe_q[MulLat-1:1], pair_chan_q};
      tone_pipe_q  <= {tone_pipe_q[MulLat-1:1], pair_tone_q};
    end
  end

  assign sum_part = part_pipe_q[MulLat];
  assign sum_digit = Order[sum_part];
  assign sum_weight = 3'(sum_digit.elapsed) + 3'(sum_digit.freq);
  assign term = RefFreqW'(prod[2*DigitW-1:0]) << (DigitW * sum_weight);
  assign unused_prod = ^prod[2*OperW-1:2*DigitW];

  always_ff @(posedge clk_i) begin
    if (sum_part == '0) begin
      acc_q <= term;
    end else begin
      acc_q <= acc_q + term;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_done_q <= 1'b0;
      sum_chan_q <= '0;
      sum_tone_q <= '0;
      valid_o    <= 1'b0;
      chan_o     <= '0;
      tone_o     <= '0;
    end else begin
      sum_done_q <= valid_pipe_q[MulLat] && (sum_part == PartW'(NumPart - 1));
      sum_chan_q <= chan_pipe_q[MulLat];
      sum_tone_q <= tone_pipe_q[MulLat];
      valid_o    <= sum_done_q;
      chan_o     <= sum_chan_q;
      tone_o     <= sum_tone_q;
    end
  end

  // the phase of the pair is picked while its last digit is summed
  logic [TonePhaseW-1:0] ref_phase_q;

  always_ff @(posedge clk_i) begin
    ref_phase_q <= cfg_i[chan_pipe_q[MulLat]].tone.ref_phase[tone_pipe_q[MulLat]];
    ref_o       <= ref_phase_q + acc_q[RefFreqW-1-:TonePhaseW];
  end

  assign start_o = start;
  assign busy    = run_q || (|valid_pipe_q) || sum_done_q || valid_o;

  `TG_ASSERT(a_tone_in_range, tone_q < ToneW'(NumTone))
  `TG_ASSERT_IMPL(a_no_restart_while_busy, start, !busy)
  `TG_ASSERT_IMPL(a_pick_of_load, start || pair_end, load_chan == $past(pick_chan))

endmodule
