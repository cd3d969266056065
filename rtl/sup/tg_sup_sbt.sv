// -----------------------------------------------------------------------------
// tg_sup_sbt.sv : sideband test correlators and power integration
// -----------------------------------------------------------------------------

module tg_sup_sbt
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // the epoch flag of the stream is not used by the test
    /* verilator lint_off UNUSEDSIGNAL */
    input cs_sample_t               cs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input chan_cfg_t  [NumChan-1:0] cfg_i,
    input logic       [NumChan-1:0] eligible_i,

    output logic        [NumChan-1:0] false_lock_o,
    output logic        [        7:0] fit_code_o,
    output logic signed [  FreqW-1:0] fit_step_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned NumPos = 2 * NumTone + 1;
  localparam int unsigned AccW = 48;
  localparam int unsigned AmpW = 24;
  localparam int unsigned PowW = 48;
  localparam int unsigned BlockLen = 2048;
  localparam int unsigned BlockCntW = 11;
  localparam int unsigned AmpShift = 20;

  typedef enum logic [1:0] {
    SbtIdle = 2'd0,
    SbtRun  = 2'd1,
    SbtFit  = 2'd2
  } sbt_state_e;

  // ===========================================================================
  // Channel selection
  // ===========================================================================

  sbt_state_e              state_q;
  logic        [ChanW-1:0] chan_q;
  logic        [ChanW-1:0] next_q;
  tone_cfg_t               tone_q;
  logic        [     15:0] blocks_q;
  logic        [     15:0] block_limit;
  logic                    abort;
  logic                    block_end;
  logic                    fit_start;
  logic                    fit_done;
  logic                    fit_busy_q;
  logic                    drained;
  logic        [      7:0] fit_code;
  logic                    fit_false;
  logic signed [FreqW-1:0] fit_step;

  assign block_limit = (cfg_i[chan_q].loop.sbt_window >> 5) == '0 ? 16'd1 :
                       cfg_i[chan_q].loop.sbt_window >> 5;

  // Every channel's tone set is compared with the held one and the channel
  // select follows the comparison, because a select ahead of it would drive
  // the whole set's width from one register.
  logic [NumChan-1:0] tone_moved;

  for (genvar c = 0; c < NumChan; c++) begin : g_moved
    assign tone_moved[c] = cfg_i[c].tone != tone_q;
  end

  assign abort = state_q != SbtIdle && (!eligible_i[chan_q] || tone_moved[chan_q]);

  logic verdict;

  assign verdict = state_q == SbtFit && !abort && fit_done;

  // A channel with no finished test since it entered TRACK goes first, so
  // that a lock stepped onto another line is tested again without waiting
  // for a test of every other channel.
  logic [NumChan-1:0] tested_q;
  logic [NumChan-1:0] untested;
  logic [NumChan-1:0] wanted;

  assign untested = eligible_i & ~tested_q;
  assign wanted   = (untested != '0) ? untested : eligible_i;

  for (genvar c = 0; c < NumChan; c++) begin : g_tested
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tested_q[c] <= 1'b0;
      end else if (!eligible_i[c]) begin
        tested_q[c] <= 1'b0;
      end else if (verdict && chan_q == ChanW'(c)) begin
        tested_q[c] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= SbtIdle;
      chan_q     <= '0;
      next_q     <= '0;
      tone_q     <= '0;
      blocks_q   <= '0;
      fit_code_o <= '0;
      fit_step_o <= '0;
    end else begin
      unique case (state_q)
        SbtIdle: begin
          if (drained) begin
            next_q <= next_q + 1'b1;
            if (wanted[next_q]) begin
              state_q  <= SbtRun;
              chan_q   <= next_q;
              tone_q   <= cfg_i[next_q].tone;
              blocks_q <= '0;
            end
          end
        end
        SbtRun: begin
          if (abort) begin
            state_q <= SbtIdle;
          end else if (block_end) begin
            blocks_q <= blocks_q + 1'b1;
            if (blocks_q + 1'b1 >= block_limit) begin
              state_q <= SbtFit;
            end
          end
        end
        SbtFit: begin
          if (abort) begin
            state_q <= SbtIdle;
          end else if (fit_done) begin
            state_q    <= SbtIdle;
            fit_code_o <= fit_code;
            fit_step_o <= fit_step;
          end
        end
        default: state_q <= SbtIdle;
      endcase
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_verdict
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        false_lock_o[c] <= 1'b0;
      end else begin
        false_lock_o[c] <= verdict && chan_q == ChanW'(c) && fit_false;
      end
    end
  end

  // ===========================================================================
  // Correlators
  // ===========================================================================

  // One sine and cosine serves the upper and lower position of a tone, so
  // five tones take five cycles of the sixteen between samples of a channel.
  logic                                        take;
  logic signed [      CsW-1:0]                 re_q;
  logic signed [      CsW-1:0]                 im_q;
  logic        [  NumTone-1:0][TonePhaseW-1:0] phase_q;
  logic        [          2:0]                 tone_seq_q;
  logic                                        tone_busy_q;
  logic        [BlockCntW-1:0]                 count_q;
  logic        [          3:0]                 dump_wait_q;

  assign take = cs_i.valid && cs_i.chan == chan_q && state_q == SbtRun && !abort &&
                dump_wait_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tone_seq_q  <= '0;
      tone_busy_q <= 1'b0;
      count_q     <= '0;
    end else begin
      if (state_q == SbtIdle) begin
        count_q <= '0;
      end
      if (take) begin
        tone_seq_q  <= '0;
        tone_busy_q <= 1'b1;
        count_q     <= count_q + 1'b1;
      end else if (tone_busy_q) begin
        tone_seq_q  <= tone_seq_q + 1'b1;
        tone_busy_q <= tone_seq_q != 3'(NumTone - 1);
      end
    end
  end

  // tone phases, one add on the phase and frequency of the tone in turn
  logic                  phase_step;
  logic [TonePhaseW-1:0] phase_sum;

  assign phase_step = tone_busy_q && !take;
  assign phase_sum  = phase_q[tone_seq_q] + tone_q.freq[tone_seq_q];

  for (genvar k = 0; k < NumTone; k++) begin : g_phase
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[k] <= '0;
      end else if (phase_step && tone_seq_q == 3'(k)) begin
        phase_q[k] <= phase_sum;
      end else if (state_q == SbtIdle) begin
        phase_q[k] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      re_q <= cs_i.re;
      im_q <= cs_i.im;
    end
  end

  logic signed [SinCosW-1:0] sin_w;
  logic signed [SinCosW-1:0] cos_w;

  tg_sincos u_sincos (
      .clk_i  (clk_i),
      .phase_i(phase_q[tone_seq_q][TonePhaseW-1-:SinCosPhaseW]),
      .sin_o  (sin_w),
      .cos_o  (cos_w)
  );

  // tone index and valid alongside the sine pipeline
  logic [SinCosLat:0]      sc_valid_q;
  logic [SinCosLat:0][2:0] sc_tone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_valid_q <= '0;
      sc_tone_q  <= '0;
    end else begin
      sc_valid_q <= {sc_valid_q[SinCosLat-1:0], tone_busy_q && !take};
      sc_tone_q  <= {sc_tone_q[SinCosLat-1:0], tone_seq_q};
    end
  end

  // I cos, Q sin, Q cos, I sin
  logic signed [3:0][CsW+SinCosW-1:0] prod;
  logic signed [3:0][        CsW-1:0] pa;
  logic signed [3:0][    SinCosW-1:0] pb;

  assign pa = {re_q, im_q, im_q, re_q};
  assign pb = {cos_w, sin_w, cos_w, sin_w};

  for (genvar i = 0; i < 4; i++) begin : g_mul
    tg_mul #(
        .AW    (CsW),
        .BW    (SinCosW),
        .Stages(2)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  (pa[i]),
        .b_i  (pb[i]),
        .p_o  (prod[i])
    );
  end

  logic [1:0]      mv_q;
  logic [1:0][2:0] mt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mv_q <= '0;
      mt_q <= '0;
    end else begin
      mv_q <= {mv_q[0], sc_valid_q[SinCosLat-1]};
      mt_q <= {mt_q[0], sc_tone_q[SinCosLat-1]};
    end
  end

  logic                        mul_valid;
  logic        [          2:0] mul_tone;
  logic signed [CsW+SinCosW:0] ic;
  logic signed [CsW+SinCosW:0] qs;
  logic signed [CsW+SinCosW:0] qc;
  logic signed [CsW+SinCosW:0] is;

  assign mul_valid = mv_q[1];
  assign mul_tone  = mt_q[1];
  assign ic        = (CsW + SinCosW + 1)'($signed(prod[3]));
  assign qs        = (CsW + SinCosW + 1)'($signed(prod[2]));
  assign qc        = (CsW + SinCosW + 1)'($signed(prod[1]));
  assign is        = (CsW + SinCosW + 1)'($signed(prod[0]));

  // position 0 is the carrier, 1 + 2k the upper and 2 + 2k the lower of tone k
  logic [NumPos-1:0][AccW-1:0] acc_re_q;
  logic [NumPos-1:0][AccW-1:0] acc_im_q;
  logic [NumPos-1:0][AccW-1:0] blk_re_q;
  logic [NumPos-1:0][AccW-1:0] blk_im_q;
  logic                        dump_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_q      <= 1'b0;
      dump_wait_q <= '0;
    end else begin
      dump_q <= 1'b0;
      if (state_q == SbtIdle) begin
        dump_wait_q <= '0;
      end else if (take && count_q == BlockCntW'(BlockLen - 1)) begin
        dump_wait_q <= 4'd12;
      end else if (dump_wait_q != '0) begin
        dump_wait_q <= dump_wait_q - 1'b1;
        dump_q      <= dump_wait_q == 4'd1;
      end
    end
  end

  assign block_end = dump_q;

  logic clear;

  assign clear = state_q == SbtIdle || dump_q;

  // Each sum is added one cycle after its operands, and an add whose cycle
  // would have cleared the sums is dropped, so the sums at a dump are those
  // of adds in the cycle of the operands. The last products of a block arrive
  // one cycle ahead of the dump, which leaves room for this stage.
  localparam int unsigned LineW = CsW + SinCosW + 2;

  logic                    sample_add_q;
  logic                    line_add_q;
  logic        [      2:0] line_tone_q;
  logic signed [LineW-1:0] upper_re_q;
  logic signed [LineW-1:0] upper_im_q;
  logic signed [LineW-1:0] lower_re_q;
  logic signed [LineW-1:0] lower_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_add_q <= 1'b0;
      line_add_q   <= 1'b0;
      line_tone_q  <= '0;
    end else begin
      sample_add_q <= take && !clear;
      line_add_q   <= mul_valid && !clear;
      line_tone_q  <= mul_tone;
    end
  end

  always_ff @(posedge clk_i) begin
    upper_re_q <= LineW'(ic) + LineW'(qs);
    upper_im_q <= LineW'(qc) - LineW'(is);
    lower_re_q <= LineW'(ic) - LineW'(qs);
    lower_im_q <= LineW'(qc) + LineW'(is);
  end

  // carrier, as the plain sum of the samples
  always_ff @(posedge clk_i) begin
    if (clear) begin
      acc_re_q[0] <= '0;
      acc_im_q[0] <= '0;
    end else if (sample_add_q) begin
      acc_re_q[0] <= acc_re_q[0] + AccW'(re_q);
      acc_im_q[0] <= acc_im_q[0] + AccW'(im_q);
    end
  end

  // sidebands, the pair of the tone in turn
  logic [AccW-1:0] upper_re_sum;
  logic [AccW-1:0] upper_im_sum;
  logic [AccW-1:0] lower_re_sum;
  logic [AccW-1:0] lower_im_sum;

  assign upper_re_sum = acc_re_q[1+2*line_tone_q] + AccW'(upper_re_q);
  assign upper_im_sum = acc_im_q[1+2*line_tone_q] + AccW'(upper_im_q);
  assign lower_re_sum = acc_re_q[2+2*line_tone_q] + AccW'(lower_re_q);
  assign lower_im_sum = acc_im_q[2+2*line_tone_q] + AccW'(lower_im_q);

  for (genvar k = 0; k < NumTone; k++) begin : g_line
    always_ff @(posedge clk_i) begin
      if (clear) begin
        acc_re_q[1+2*k] <= '0;
        acc_im_q[1+2*k] <= '0;
        acc_re_q[2+2*k] <= '0;
        acc_im_q[2+2*k] <= '0;
      end else if (line_add_q && line_tone_q == 3'(k)) begin
        acc_re_q[1+2*k] <= upper_re_sum;
        acc_im_q[1+2*k] <= upper_im_sum;
        acc_re_q[2+2*k] <= lower_re_sum;
        acc_im_q[2+2*k] <= lower_im_sum;
      end
    end
  end

  // the carrier scaled by 2^15 - 1 at the dump, as the samples were
  always_ff @(posedge clk_i) begin
    if (dump_q) begin
      blk_re_q    <= acc_re_q;
      blk_im_q    <= acc_im_q;
      blk_re_q[0] <= (acc_re_q[0] << 15) - acc_re_q[0];
      blk_im_q[0] <= (acc_im_q[0] << 15) - acc_im_q[0];
    end
  end

  // ===========================================================================
  // Block powers
  // ===========================================================================

  function automatic logic signed [AmpW-1:0] amp(input logic signed [AccW-1:0] value);
    logic signed [AccW-1:0] shifted;
    shifted = value >>> AmpShift;
    if (shifted > AccW'((1 << (AmpW - 1)) - 1)) begin
      return AmpW'((1 << (AmpW - 1)) - 1);
    end else if (shifted < -AccW'(1 << (AmpW - 1))) begin
      return AmpW'(-(1 << (AmpW - 1)));
    end
    return shifted[AmpW-1:0];
  endfunction

  logic        [       3:0]           pow_idx_q;
  logic                               pow_busy_q;
  logic signed [  AmpW-1:0]           sq_re_q;
  logic signed [  AmpW-1:0]           sq_im_q;
  logic        [       2:0]           pv_q;
  logic        [       2:0][     3:0] pi_q;
  logic        [NumPos-1:0][PowW-1:0] pow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pow_idx_q  <= '0;
      pow_busy_q <= 1'b0;
      pv_q       <= '0;
      pi_q       <= '0;
    end else begin
      if (dump_q) begin
        pow_idx_q  <= '0;
        pow_busy_q <= 1'b1;
      end else if (pow_busy_q) begin
        pow_idx_q  <= pow_idx_q + 1'b1;
        pow_busy_q <= pow_idx_q != 4'(NumPos - 1);
      end
      pv_q <= {pv_q[1:0], pow_busy_q && !dump_q};
      pi_q <= {pi_q[1:0], pow_idx_q};
    end
  end

  always_ff @(posedge clk_i) begin
    sq_re_q <= amp(blk_re_q[pow_idx_q]);
    sq_im_q <= amp(blk_im_q[pow_idx_q]);
  end

  // Squares from half-width products, a^2 = h^2 2^24 + 2 h l 2^12 + l^2 with
  // h the signed upper and l the unsigned lower half of the amplitude.
  localparam int unsigned SqHalfW = AmpW / 2;

  logic signed [2*SqHalfW-1:0] re_hh;
  logic signed [  2*SqHalfW:0] re_hl;
  // l^2 is below 2^24, so the top bits of the low products are zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [2*SqHalfW+1:0] re_ll;
  logic signed [2*SqHalfW-1:0] im_hh;
  logic signed [  2*SqHalfW:0] im_hl;
  logic signed [2*SqHalfW+1:0] im_ll;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_mul #(
      .AW    (SqHalfW),
      .BW    (SqHalfW),
      .Stages(2)
  ) u_sq_re_hh (
      .clk_i(clk_i),
      .a_i  (sq_re_q[AmpW-1:SqHalfW]),
      .b_i  (sq_re_q[AmpW-1:SqHalfW]),
      .p_o  (re_hh)
  );

  tg_mul #(
      .AW    (SqHalfW),
      .BW    (SqHalfW + 1),
      .Stages(2)
  ) u_sq_re_hl (
      .clk_i(clk_i),
      .a_i  (sq_re_q[AmpW-1:SqHalfW]),
      .b_i  ({1'b0, sq_re_q[SqHalfW-1:0]}),
      .p_o  (re_hl)
  );

  tg_mul #(
      .AW    (SqHalfW + 1),
      .BW    (SqHalfW + 1),
      .Stages(2)
  ) u_sq_re_ll (
      .clk_i(clk_i),
      .a_i  ({1'b0, sq_re_q[SqHalfW-1:0]}),
      .b_i  ({1'b0, sq_re_q[SqHalfW-1:0]}),
      .p_o  (re_ll)
  );

  tg_mul #(
      .AW    (SqHalfW),
      .BW    (SqHalfW),
      .Stages(2)
  ) u_sq_im_hh (
      .clk_i(clk_i),
      .a_i  (sq_im_q[AmpW-1:SqHalfW]),
      .b_i  (sq_im_q[AmpW-1:SqHalfW]),
      .p_o  (im_hh)
  );

  tg_mul #(
      .AW    (SqHalfW),
      .BW    (SqHalfW + 1),
      .Stages(2)
  ) u_sq_im_hl (
      .clk_i(clk_i),
      .a_i  (sq_im_q[AmpW-1:SqHalfW]),
      .b_i  ({1'b0, sq_im_q[SqHalfW-1:0]}),
      .p_o  (im_hl)
  );

  tg_mul #(
      .AW    (SqHalfW + 1),
      .BW    (SqHalfW + 1),
      .Stages(2)
  ) u_sq_im_ll (
      .clk_i(clk_i),
      .a_i  ({1'b0, sq_im_q[SqHalfW-1:0]}),
      .b_i  ({1'b0, sq_im_q[SqHalfW-1:0]}),
      .p_o  (im_ll)
  );

  // h^2 and l^2 do not overlap, so they are joined and the cross term added
  logic [PowW-1:0] square_re_q;
  logic [PowW-1:0] square_im_q;
  logic [PowW-1:0] block_pow_q;

  always_ff @(posedge clk_i) begin
    square_re_q <= {re_hh, re_ll[2*SqHalfW-1:0]} + (PowW'(re_hl) << (SqHalfW + 1));
    square_im_q <= {im_hh, im_ll[2*SqHalfW-1:0]} + (PowW'(im_hl) << (SqHalfW + 1));
    block_pow_q <= square_re_q + square_im_q;
  end

  // A power is written two cycles after the cycle that gates it, and is
  // dropped if the powers are cleared in between.
  logic [1:0]      pow_add_q;
  logic [1:0][3:0] pow_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pow_add_q <= '0;
      pow_pos_q <= '0;
    end else begin
      pow_add_q <= {
        pow_add_q[0] && state_q != SbtIdle, pv_q[2] && !fit_busy_q && state_q != SbtIdle
      };
      pow_pos_q <= {pow_pos_q[0], pi_q[2]};
    end
  end

  // saturating sum of the block powers
  logic [PowW:0] pow_sum;

  assign pow_sum = {1'b0, pow_q[pow_pos_q[1]]} + (PowW + 1)'(block_pow_q >> 16);

  for (genvar p = 0; p < NumPos; p++) begin : g_pow
    always_ff @(posedge clk_i) begin
      if (state_q == SbtIdle) begin
        pow_q[p] <= '0;
      end else if (pow_add_q[1] && pow_pos_q[1] == 4'(p)) begin
        pow_q[p] <= pow_sum[PowW] ? '1 : pow_sum[PowW-1:0];
      end
    end
  end

  // ===========================================================================
  // Pattern fit
  // ===========================================================================

  // The fit starts as the last power enters its two write cycles. It reads
  // the powers in order from its second cycle, the last one in its twelfth.
  assign fit_start = state_q == SbtFit && !abort && !fit_busy_q && pv_q[2] &&
                     pi_q[2] == 4'(NumPos - 1);

  // A fit runs to its end once started, so the busy flag outlives an
  // abandoned test and holds the next one off until the fit is done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_busy_q <= 1'b0;
    end else if (fit_done) begin
      fit_busy_q <= 1'b0;
    end else if (fit_start) begin
      fit_busy_q <= 1'b1;
    end
  end

  tg_sup_fit u_fit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(fit_start),
      .tone_i (tone_q),
      .pow_i  (pow_q),
      .done_o (fit_done),
      .false_o(fit_false),
      .code_o (fit_code),
      .step_o (fit_step)
  );

  // ===========================================================================
  // Drain
  // ===========================================================================

  // An abandoned test leaves its tone steps, power writes and fit running,
  // and only its pending dump is dropped. The next test starts once all of
  // them are done, because a sample taken earlier would restart a
  // half-finished step and the late writes would land in the cleared sums
  // and powers of the next channel.
  assign drained = !tone_busy_q && sc_valid_q == '0 && mv_q == '0 && !line_add_q &&
                   !sample_add_q && dump_wait_q == '0 && !dump_q && !pow_busy_q &&
                   pv_q == '0 && pow_add_q == '0 && !fit_busy_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_no_sample_while_busy, !(take && tone_busy_q))
  `TG_ASSERT_ONEHOT0(a_one_verdict, false_lock_o)
  `TG_ASSERT(a_fit_held_off, !(fit_busy_q && state_q == SbtRun))
  `TG_ASSERT(a_tone_seq_range, !tone_busy_q || tone_seq_q < 3'(NumTone))
  `TG_ASSERT(a_pow_idx_range, !pow_busy_q || pow_idx_q < 4'(NumPos))
  `TG_ASSERT(a_dump_wait_range, dump_wait_q <= 4'd12)

`ifndef SYNTHESIS
  // nothing of an earlier test is in flight from a start to its first sample
  logic fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else if (state_q == SbtIdle) begin
      fresh_q <= 1'b1;
    end else if (take) begin
      fresh_q <= 1'b0;
    end
  end

  `TG_ASSERT(a_fresh_test_drained, !(fresh_q && state_q != SbtIdle) || drained)
`endif

endmodule
