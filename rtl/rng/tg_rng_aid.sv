// -----------------------------------------------------------------------------
// tg_rng_aid.sv : Doppler-aided tone NCO frequencies
// -----------------------------------------------------------------------------

module tg_rng_aid
  import tg_pkg::*;
  import tg_math_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t    [NumChan-1:0] cfg_i,
    input loop_status_t [NumChan-1:0] loop_i,

    output logic [NumTone-1:0][NumChan-1:0][ToneFreqW-1:0] freq_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned OffsetW = 44;
  localparam int unsigned AidW = 32;
  localparam int unsigned DigitW = 15;
  localparam int unsigned NumDigit = 3;
  localparam int unsigned NumPart = NumDigit * NumDigit;
  localparam int unsigned PartW = $clog2(NumPart);
  localparam int unsigned OperW = 18;
  localparam int unsigned MulLat = 2;
  localparam int unsigned AccW = 48;

  // The product is formed from 15-bit digits, lowest weight first, and the
  // sum is shifted down by one digit whenever the weight rises, so the three
  // shifts give the floor of the product over 2^45 exactly.
  typedef struct packed {
    logic [1:0] offset;
    logic [1:0] aid;
  } digit_t;

  localparam digit_t [NumPart-1:0] Order = '{
      '{offset: 2'd2, aid: 2'd2},
      '{offset: 2'd2, aid: 2'd1},
      '{offset: 2'd1, aid: 2'd2},
      '{offset: 2'd2, aid: 2'd0},
      '{offset: 2'd1, aid: 2'd1},
      '{offset: 2'd0, aid: 2'd2},
      '{offset: 2'd1, aid: 2'd0},
      '{offset: 2'd0, aid: 2'd1},
      '{offset: 2'd0, aid: 2'd0}
  };

  function automatic logic [2:0] weight(digit_t d);
    return 3'(d.offset) + 3'(d.aid);
  endfunction

  // ===========================================================================
  // Round-robin over channel and tone, one pair every NumPart cycles
  // ===========================================================================

  // The loop, nominal and aid selects each take their own copy of the
  // channel and tone, so that no select bit drives more than one operand.
  localparam int unsigned NumCopy = 3;
  localparam int unsigned CopyLoop = 0;
  localparam int unsigned CopyNominal = 1;
  localparam int unsigned CopyAid = 2;

  logic [  ChanW-1:0]            chan_q;
  logic [  ToneW-1:0]            tone_q;
  logic [  ChanW-1:0]            chan_next;
  logic [  ToneW-1:0]            tone_next;
  logic [NumCopy-1:0][ChanW-1:0] chan_copy_q;
  logic [NumCopy-1:0][ToneW-1:0] tone_copy_q;
  logic [  PartW-1:0]            part_q;
  logic                          pair_end;

  assign pair_end = (part_q == PartW'(NumPart - 1));

  always_comb begin
    chan_next = chan_q;
    tone_next = tone_q;
    if (pair_end) begin
      if (tone_q == ToneW'(NumTone - 1)) begin
        tone_next = '0;
        chan_next = chan_q + ChanW'(1);
      end else begin
        tone_next = tone_q + ToneW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_q <= '0;
      tone_q <= '0;
      part_q <= '0;
    end else begin
      chan_q <= chan_next;
      tone_q <= tone_next;
      part_q <= pair_end ? '0 : part_q + PartW'(1);
    end
  end

  for (genvar u = 0; u < NumCopy; u++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chan_copy_q[u] <= '0;
        tone_copy_q[u] <= '0;
      end else begin
        chan_copy_q[u] <= chan_next;
        tone_copy_q[u] <= tone_next;
      end
    end
  end

  // ===========================================================================
  // Carrier offset
  // ===========================================================================

  logic signed [  FreqW-1:0] nominal_freq;
  logic signed [  FreqW-1:0] loop_freq_q;
  logic signed [  FreqW-1:0] nominal_freq_q;
  logic        [   AidW-1:0] aid_next_q;
  logic signed [    FreqW:0] offset_full;
  logic signed [OffsetW-1:0] offset_q;
  logic        [   AidW-1:0] aid_q;
  logic        [  ChanW-1:0] pair_chan_q;
  logic        [  ToneW-1:0] pair_tone_q;

  // The concatenation is unsigned, so it goes through a signed net to be
  // sign-extended. A negative nominal word would otherwise saturate the offset.
  assign nominal_freq = {cfg_i[chan_copy_q[CopyNominal]].nominal, FreqFracW'(0)};

  // operand select, a cycle ahead of the offset
  always_ff @(posedge clk_i) begin
    loop_freq_q    <= loop_i[chan_copy_q[CopyLoop]].freq;
    nominal_freq_q <= nominal_freq;
    aid_next_q     <= cfg_i[chan_copy_q[CopyAid]].tone.aid[tone_copy_q[CopyAid]];
  end

  assign offset_full = (FreqW + 1)'(loop_freq_q) - (FreqW + 1)'(nominal_freq_q);

  // operands of the next pair, taken in the last cycle of the current one
  always_ff @(posedge clk_i) begin
    if (pair_end) begin
      offset_q    <= OffsetW'(sat_full(MathW'(offset_full), OffsetW));
      aid_q       <= aid_next_q;
      pair_chan_q <= chan_q;
      pair_tone_q <= tone_q;
    end
  end

  // ===========================================================================
  // Digit products
  // ===========================================================================

  logic signed [  OperW-1:0] offset_digit;
  logic        [  OperW-1:0] aid_digit;
  logic signed [2*OperW-1:0] prod;
  digit_t                    digit;

  assign digit = Order[part_q];

  always_comb begin
    unique case (digit.offset)
      2'd0: offset_digit = OperW'(offset_q[DigitW-1:0]);
      2'd1: offset_digit = OperW'(offset_q[2*DigitW-1:DigitW]);
      default: offset_digit = OperW'($signed(offset_q[OffsetW-1:2*DigitW]));
    endcase
    unique case (digit.aid)
      2'd0: aid_digit = OperW'(aid_q[DigitW-1:0]);
      2'd1: aid_digit = OperW'(aid_q[2*DigitW-1:DigitW]);
      default: aid_digit = OperW'(aid_q[AidW-1:2*DigitW]);
    endcase
  end

  tg_mul #(
      .AW    (OperW),
      .BW    (OperW),
      .Stages(MulLat)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  (offset_digit),
      .b_i  ($signed(aid_digit)),
      .p_o  (prod)
  );

  // ===========================================================================
  // Digit sum
  // ===========================================================================

  logic        [ MulLat:1][PartW-1:0] part_pipe_q;
  logic        [ MulLat:1][ChanW-1:0] chan_pipe_q;
  logic        [ MulLat:1][ToneW-1:0] tone_pipe_q;
  logic        [ MulLat:1]            fill_q;
  logic        [PartW-1:0]            sum_part;
  logic        [      2:0]            sum_weight;
  logic        [      2:0]            prev_weight;
  logic signed [ AccW-1:0]            term;
  logic signed [ AccW-1:0]            acc_q;
  logic                               first_q;
  logic                               done_q;
  logic        [ChanW-1:0]            done_chan_q;
  logic        [ToneW-1:0]            done_tone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_pipe_q <= '0;
      chan_pipe_q <= '0;
      tone_pipe_q <= '0;
      fill_q      <= '0;
    end else begin
      part_pipe_q <= {part_pipe_q[MulLat-1:1], part_q};
      chan_pipe_q <= {chan_pipe_q[MulLat-1:1], pair_chan_q};
      tone_pipe_q <= {tone_pipe_q[MulLat-1:1], pair_tone_q};
      fill_q      <= {fill_q[MulLat-1:1], 1'b1};
    end
  end

  assign sum_part = part_pipe_q[MulLat];
  assign sum_weight = weight(Order[part_pipe_q[MulLat-1]]);
  assign prev_weight = (part_pipe_q[MulLat-1] == '0) ? 3'd0 : weight(
      Order[part_pipe_q[MulLat-1]-PartW'(1)]
  );

  // The accumulator controls are decoded a cycle ahead from the part
  // pipeline, so only registered bits steer the adder.
  logic sum_first_q;
  logic sum_down_q;
  logic sum_top_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_first_q <= 1'b1;
      sum_down_q  <= 1'b0;
      sum_top_q   <= 1'b0;
    end else begin
      sum_first_q <= part_pipe_q[MulLat-1] == '0;
      sum_down_q  <= sum_weight != prev_weight && sum_weight != 3'd4;
      sum_top_q   <= sum_weight == 3'd4;
    end
  end

  // the top weight lies above 2^45, so it is added one digit up unshifted
  assign term = sum_top_q ? (AccW'(prod) <<< DigitW) : AccW'(prod);

  always_ff @(posedge clk_i) begin
    if (sum_first_q) begin
      acc_q <= term;
    end else if (sum_down_q) begin
      acc_q <= (acc_q >>> DigitW) + term;
    end else begin
      acc_q <= acc_q + term;
    end
  end

  // The first pair after reset has no operands yet, so its sum is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q     <= 1'b1;
      done_q      <= 1'b0;
      done_chan_q <= '0;
      done_tone_q <= '0;
    end else begin
      done_q <= fill_q[MulLat] && (sum_part == PartW'(NumPart - 1)) && !first_q;
      if (fill_q[MulLat] && sum_part == PartW'(NumPart - 1)) begin
        first_q <= 1'b0;
      end
      done_chan_q <= chan_pipe_q[MulLat];
      done_tone_q <= tone_pipe_q[MulLat];
    end
  end

  // ===========================================================================
  // Aided frequency
  // ===========================================================================

  // The tone frequency of the pair is picked while its last digit is summed,
  // and one subtractor serves every register. Baseband frequency falls as
  // the IF rises, hence the minus sign.
  logic [ToneFreqW-1:0] tone_freq_q;
  logic [ToneFreqW-1:0] freq_next;

  always_ff @(posedge clk_i) begin
    tone_freq_q <= cfg_i[chan_pipe_q[MulLat]].tone.freq[tone_pipe_q[MulLat]];
  end

  assign freq_next = tone_freq_q - acc_q[ToneFreqW-1:0];

  for (genvar k = 0; k < NumTone; k++) begin : g_freq_tone
    for (genvar c = 0; c < NumChan; c++) begin : g_freq_chan
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          freq_o[k][c] <= '0;
        end else if (done_q && done_chan_q == ChanW'(c) && done_tone_q == ToneW'(k)) begin
          freq_o[k][c] <= freq_next;
        end
      end
    end
  end

  logic unused_acc;

  assign unused_acc = ^acc_q[AccW-1:ToneFreqW];

  `TG_ASSERT(a_tone_in_range, tone_q < ToneW'(NumTone))
  `TG_ASSERT(a_copies, chan_copy_q == {NumCopy{chan_q}} && tone_copy_q == {NumCopy{tone_q}})
  `TG_ASSERT(a_sum_first, sum_first_q == (sum_part == '0))
  `TG_ASSERT_KNOWN(a_freq_known, freq_o)

endmodule
