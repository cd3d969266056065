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
  logic        [      7:0] fit_code;
  logic                    fit_false;
  logic signed [FreqW-1:0] fit_step;

  assign block_limit = (cfg_i[chan_q].loop.sbt_window >> 5) == '0 ? 16'd1 :
                       cfg_i[chan_q].loop.sbt_window >> 5;
  assign abort = state_q != SbtIdle && (!eligible_i[chan_q] || cfg_i[chan_q].tone != tone_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SbtIdle;
      chan_q       <= '0;
      next_q       <= '0;
      tone_q       <= '0;
      blocks_q     <= '0;
      false_lock_o <= '0;
      fit_code_o   <= '0;
      fit_step_o   <= '0;
    end else begin
      false_lock_o <= '0;
      unique case (state_q)
        SbtIdle: begin
          next_q <= next_q + 1'b1;
          if (eligible_i[next_q]) begin
            state_q  <= SbtRun;
            chan_q   <= next_q;
            tone_q   <= cfg_i[next_q].tone;
            blocks_q <= '0;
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
            state_q              <= SbtIdle;
            false_lock_o[chan_q] <= fit_false;
            fit_code_o           <= fit_code;
            fit_step_o           <= fit_step;
          end
        end
        default: state_q <= SbtIdle;
      endcase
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
      phase_q     <= '0;
    end else begin
      if (state_q == SbtIdle) begin
        count_q <= '0;
        phase_q <= '0;
      end
      if (take) begin
        tone_seq_q  <= '0;
        tone_busy_q <= 1'b1;
        count_q     <= count_q + 1'b1;
      end else if (tone_busy_q) begin
        phase_q[tone_seq_q] <= phase_q[tone_seq_q] + tone_q.freq[tone_seq_q];
        tone_seq_q          <= tone_seq_q + 1'b1;
        tone_busy_q         <= tone_seq_q != 3'(NumTone - 1);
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
      if (take && count_q == BlockCntW'(BlockLen - 1)) begin
        dump_wait_q <= 4'd12;
      end else if (dump_wait_q != '0) begin
        dump_wait_q <= dump_wait_q - 1'b1;
        dump_q      <= dump_wait_q == 4'd1;
      end
    end
  end

  assign block_end = dump_q;

  always_ff @(posedge clk_i) begin
    if (state_q == SbtIdle || dump_q) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end else begin
      if (take) begin
        acc_re_q[0] <= $signed(acc_re_q[0]) + (AccW'(cs_i.re) <<< 15) - AccW'(cs_i.re);
        acc_im_q[0] <= $signed(acc_im_q[0]) + (AccW'(cs_i.im) <<< 15) - AccW'(cs_i.im);
      end
      if (mul_valid) begin
        acc_re_q[1+2*mul_tone] <= $signed(acc_re_q[1+2*mul_tone]) + AccW'(ic + qs);
        acc_im_q[1+2*mul_tone] <= $signed(acc_im_q[1+2*mul_tone]) + AccW'(qc - is);
        acc_re_q[2+2*mul_tone] <= $signed(acc_re_q[2+2*mul_tone]) + AccW'(ic - qs);
        acc_im_q[2+2*mul_tone] <= $signed(acc_im_q[2+2*mul_tone]) + AccW'(qc + is);
      end
    end
    if (dump_q) begin
      blk_re_q <= acc_re_q;
      blk_im_q <= acc_im_q;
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
  logic signed [2*AmpW-1:0]           sq_re;
  logic signed [2*AmpW-1:0]           sq_im;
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

  tg_mul #(
      .AW    (AmpW),
      .BW    (AmpW),
      .Stages(2)
  ) u_sq_re (
      .clk_i(clk_i),
      .a_i  (sq_re_q),
      .b_i  (sq_re_q),
      .p_o  (sq_re)
  );

  tg_mul #(
      .AW    (AmpW),
      .BW    (AmpW),
      .Stages(2)
  ) u_sq_im (
      .clk_i(clk_i),
      .a_i  (sq_im_q),
      .b_i  (sq_im_q),
      .p_o  (sq_im)
  );

  logic [2*AmpW:0] block_pow;

  assign block_pow = (2 * AmpW + 1)'($unsigned(sq_re)) + (2 * AmpW + 1)'($unsigned(sq_im));

  always_ff @(posedge clk_i) begin
    if (state_q == SbtIdle) begin
      pow_q <= '0;
    end else if (pv_q[2] && !fit_busy_q) begin
      pow_q[pi_q[2]] <= (pow_q[pi_q[2]] + PowW'(block_pow >> 16) < pow_q[pi_q[2]]) ? '1 :
                        pow_q[pi_q[2]] + PowW'(block_pow >> 16);
    end
  end

  // ===========================================================================
  // Pattern fit
  // ===========================================================================

  // the fit waits for the last block's powers
  assign fit_start = state_q == SbtFit && !fit_busy_q && pv_q[2] && pi_q[2] == 4'(NumPos - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_busy_q <= 1'b0;
    end else if (state_q != SbtFit || fit_done) begin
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
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_no_sample_while_busy, !(take && tone_busy_q))
  `TG_ASSERT_ONEHOT0(a_one_verdict, false_lock_o)

endmodule
