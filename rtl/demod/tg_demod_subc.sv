// -----------------------------------------------------------------------------
// tg_demod_subc.sv : PSK subcarrier loop on the PM output
// -----------------------------------------------------------------------------

module tg_demod_subc
  import tg_pkg::*;
  import tg_demod_pkg::*;
  import tg_math_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pm_sample_t                                  pm_i,
    input logic       [SubcSelCopies-1:0][NumChan-1:0] sel_i,
    input chan_cfg_t  [      NumChan-1:0]              cfg_i,
    input sym_iq_t                                     sym_i,
    input logic       [              1:0][NumChan-1:0] sym_sel_i,

    output tel_sample_t               tel_o,
    output logic        [NumChan-1:0] lock_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned PhaseW = 32;  // cycles Q0.32
  localparam int unsigned ScFreqW = 48;  // cycles per sample Q0.48
  localparam int unsigned FreqShift = ScFreqW - PhaseW;
  localparam int unsigned MulLat = 2;
  localparam int unsigned MixProdW = PmW + SinCosW;
  localparam int unsigned MixShift = SinCosW - 1;

  // loop error
  localparam int unsigned ArmRecipW = 17;  // 2^27 / (2 pi amplitude)
  localparam int unsigned ErrW = 18;  // cycles Q0.20
  localparam int unsigned ErrProdW = (SymIqW + 1) + (ArmRecipW + 1);
  localparam int unsigned ErrShift = 7;
  localparam int unsigned ArmHalfW = 17;  // normalized half-symbol integral
  localparam int unsigned HalfShift = 9;
  localparam int unsigned HalfProdW = SymIqW + ArmRecipW + 1;
  localparam int unsigned CrossProdW = 2 * ArmHalfW;
  localparam int unsigned CrossW = CrossProdW + 1;
  localparam int unsigned CrossShift = 14;
  localparam int unsigned ScRateW = 17;  // symbol rate bits [27:11]
  localparam int unsigned RateLsb = 11;
  localparam int unsigned UpdateProdW = ErrW + ScRateW + 1;

  // gains as left shifts of error x rate into the Q0.48 frequency
  localparam int unsigned KiWideShift = 0;  // 2^-7 per symbol
  localparam int unsigned KiNarrowRight = 4;  // 2^-11
  localparam int unsigned KfShift = 4;  // 0.010 per symbol

  // proportional gain as a phase step, error Q0.20 into phase Q0.32
  localparam int unsigned KpWideShift = 9;  // 2^-3
  localparam int unsigned KpNarrowShift = 7;  // 2^-5

  // amplitude and lock filters
  localparam int unsigned AmpFracW = 6;
  localparam int unsigned AmpW = SymIqW + AmpFracW;
  localparam int unsigned SettleW = 7;
  localparam int unsigned ShiftW = 3;

  // error clips, cycles per symbol in the Q0.20 scale
  localparam logic signed [ErrW-1:0] ErrLimit = 18'sd131071;  // 0.125
  localparam logic signed [CrossW-1:0] FreqLimit = 35'sd20860;  // 0.25 over 4 pi

  localparam logic [ArmRecipW-1:0] RecipScale = 17'd20861;  // 2^17 / (2 pi)
  localparam int unsigned RecipShift = 10;

  typedef struct packed {
    logic                  valid;
    logic [ChanW-1:0]      chan;
    logic                  epoch;
    logic signed [PmW-1:0] value;
  } mix_tag_t;

  // ===========================================================================
  // Channel enables
  // ===========================================================================

  logic [NumChan-1:0] active;

  for (genvar c = 0; c < NumChan; c++) begin : g_active
    assign active[c] = cfg_i[c].enable && (cfg_i[c].modulation == ModPm)
                     && cfg_i[c].demod.subcarrier;
  end

  // ===========================================================================
  // Per-channel loop state
  // ===========================================================================

  logic [NumChan-1:0][   PhaseW-1:0] phase_q;
  logic [NumChan-1:0][  ScFreqW-1:0] freq_int_q;
  logic [NumChan-1:0][   PhaseW-1:0] step_q;
  logic [NumChan-1:0]                step_seq_q;
  logic [NumChan-1:0]                step_done_q;
  logic [NumChan-1:0][     AmpW-1:0] amp_i_q;
  logic [NumChan-1:0][     AmpW-1:0] amp_q_q;
  logic [NumChan-1:0][  SettleW-1:0] settle_q;
  logic [NumChan-1:0]                lock_q;
  logic [NumChan-1:0]                coarse_q;
  logic [NumChan-1:0][   SymIqW-1:0] amp_int;
  logic [NumChan-1:0][ArmRecipW-1:0] recip;

  for (genvar c = 0; c < NumChan; c++) begin : g_amp_int
    assign amp_int[c] = amp_i_q[c][AmpW-1:AmpFracW];
  end

  tg_demod_recip #(
      .FactorW (1),
      .ScaleW  (ArmRecipW),
      .NumShift(RecipShift),
      .DenW    (SymIqW),
      .QuoW    (ArmRecipW)
  ) u_recip (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .factor_i({NumChan{1'b1}}),
      .scale_i ({NumChan{RecipScale}}),
      .den_i   (amp_int),
      .quo_o   (recip)
  );

  // ===========================================================================
  // Subcarrier NCO
  // ===========================================================================

  mix_tag_t              in_tag_q;
  logic                  nco_active_q;
  logic     [PhaseW-1:0] nco_phase_q;
  logic     [PhaseW-1:0] nco_sc_q;
  logic     [PhaseW-1:0] nco_freq_q;
  logic     [PhaseW-1:0] nco_step_q;
  logic     [PhaseW-1:0] advance_phase_q;
  logic     [PhaseW-1:0] advance_freq_q;
  logic                  advance_valid_q;
  logic     [ ChanW-1:0] advance_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tag_q    <= '0;
      advance_valid_q <= 1'b0;
      advance_chan_q  <= '0;
    end else begin
      in_tag_q <= '{valid: pm_i.valid, chan: pm_i.chan, epoch: pm_i.epoch, value: pm_i.value};
      advance_valid_q <= in_tag_q.valid && nco_active_q;
      advance_chan_q <= in_tag_q.chan;
    end
  end

  // a pending proportional step is taken once, by the channel's next sample
  // The state of the sample's channel is read through one-hot copies of its
  // channel, one per operand, so no select register drives the four reads.
  logic                    nco_active;
  logic      [ PhaseW-1:0] nco_phase;
  logic      [ PhaseW-1:0] nco_sc;
  logic      [ PhaseW-1:0] nco_freq;
  logic      [ PhaseW-1:0] nco_step;

  logic      [NumChan-1:0] step_pending;
  pick_set_t               phase_set;
  pick_set_t               sc_set;
  pick_set_t               freq_set;
  pick_set_t               step_set;

  always_comb begin
    phase_set = '0;
    sc_set    = '0;
    freq_set  = '0;
    step_set  = '0;
    for (int c = 0; c < NumChan; c++) begin
      step_pending[c] = step_seq_q[c] != step_done_q[c];
      phase_set[c]    = MathW'(phase_q[c]);
      sc_set[c]       = MathW'(cfg_i[c].demod.sc_freq);
      freq_set[c]     = MathW'(freq_int_q[c][ScFreqW-1:FreqShift]);
      step_set[c]     = MathW'(step_q[c]);
    end
  end

  assign nco_active = |(sel_i[0] & active);
  assign nco_phase  = PhaseW'(pick_hot(PickMax'(sel_i[0] & active), phase_set));
  assign nco_sc     = PhaseW'(pick_hot(PickMax'(sel_i[1]), sc_set));
  assign nco_freq   = PhaseW'(pick_hot(PickMax'(sel_i[2]), freq_set));
  assign nco_step   = PhaseW'(pick_hot(PickMax'(sel_i[3] & step_pending), step_set));

  always_ff @(posedge clk_i) begin
    nco_active_q    <= nco_active;
    nco_phase_q     <= nco_phase;
    nco_sc_q        <= nco_sc;
    nco_freq_q      <= nco_freq;
    nco_step_q      <= nco_step;
    advance_phase_q <= nco_phase_q + nco_step_q;
    advance_freq_q  <= nco_sc_q + nco_freq_q;
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_phase
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[c] <= '0;
      end else if (!active[c]) begin
        phase_q[c] <= '0;
      end else if (advance_valid_q && (advance_chan_q == ChanW'(c))) begin
        phase_q[c] <= advance_phase_q + advance_freq_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_done_q[c] <= 1'b0;
      end else if (pm_i.valid && (pm_i.chan == ChanW'(c))) begin
        step_done_q[c] <= step_seq_q[c];
      end
    end
  end

  // ===========================================================================
  // Mixer: tel = pm * exp(-j phase)
  // ===========================================================================

  logic signed [ SinCosW-1:0] sin_val;
  logic signed [ SinCosW-1:0] cos_val;
  mix_tag_t    [ SinCosLat:1] data_q;
  mix_tag_t    [    MulLat:1] prod_tag_q;
  logic signed [MixProdW-1:0] prod_cos;
  logic signed [MixProdW-1:0] prod_sin;

  tg_sincos u_sincos (
      .clk_i  (clk_i),
      .phase_i(nco_phase_q[PhaseW-1-:SinCosPhaseW]),
      .sin_o  (sin_val),
      .cos_o  (cos_val)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q     <= '0;
      prod_tag_q <= '0;
    end else begin
      data_q     <= {data_q[SinCosLat-1:1], in_tag_q};
      prod_tag_q <= {prod_tag_q[MulLat-1:1], data_q[SinCosLat]};
    end
  end

  // each product takes the sample from its own register, loaded in step with
  // the last tag stage
  logic signed [1:0][PmW-1:0] mix_value_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    mix_value_q <= {2{data_q[SinCosLat-1].value}};
  end

  tg_mul #(
      .AW    (PmW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_cos (
      .clk_i(clk_i),
      .a_i  (mix_value_q[0]),
      .b_i  (cos_val),
      .p_o  (prod_cos)
  );

  tg_mul #(
      .AW    (PmW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_sin (
      .clk_i(clk_i),
      .a_i  (mix_value_q[1]),
      .b_i  (sin_val),
      .p_o  (prod_sin)
  );

  localparam logic signed [MixProdW:0] MixRound = (MixProdW + 1)'(1 << (MixShift - 1));

  logic signed [MixProdW:0] mix_re;
  logic signed [MixProdW:0] mix_im;

  assign mix_re = ((MixProdW + 1)'(prod_cos) + MixRound) >>> MixShift;
  assign mix_im = (-(MixProdW + 1)'(prod_sin) + MixRound) >>> MixShift;

  logic                    out_valid_q;
  logic        [ChanW-1:0] out_chan_q;
  logic                    out_epoch_q;
  logic signed [  CsW-1:0] out_re_q;
  logic signed [  CsW-1:0] out_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_chan_q  <= '0;
      out_epoch_q <= 1'b0;
    end else begin
      out_valid_q <= prod_tag_q[MulLat].valid;
      out_chan_q  <= prod_tag_q[MulLat].chan;
      out_epoch_q <= prod_tag_q[MulLat].epoch && prod_tag_q[MulLat].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    out_re_q <= CsW'(sat_full(MathW'(mix_re), CsW));
    out_im_q <= CsW'(sat_full(MathW'(mix_im), CsW));
  end

  assign tel_o.valid = out_valid_q;
  assign tel_o.chan  = out_chan_q;
  assign tel_o.epoch = out_epoch_q;
  assign tel_o.re    = out_re_q;
  assign tel_o.im    = out_im_q;

  // ===========================================================================
  // Symbol stage 1: operands of the symbol's channel
  // ===========================================================================

  // symbol tag, stage 1 to the last write-back
  localparam int unsigned TagLen = 12;

  logic        [  TagLen:1]                sym_valid_q;
  logic        [  TagLen:1][    ChanW-1:0] sym_chan_q;
  logic signed [  SymIqW:0]                q_signed_q;
  logic        [SymIqW-1:0]                abs_i_q;
  logic        [SymIqW-1:0]                abs_q_q;
  logic        [       4:0][ArmRecipW-1:0] recip_q;
  logic signed [SymIqW-1:0]                h1_i_q;
  logic signed [SymIqW-1:0]                h1_q_q;
  logic signed [SymIqW-1:0]                h2_i_q;
  logic signed [SymIqW-1:0]                h2_q_q;
  logic        [  AmpW-1:0]                amp_i_sel_q;
  logic        [  AmpW-1:0]                amp_q_sel_q;
  logic        [ShiftW-1:0]                amp_shift_q;

  // the filters start as running means, so the loop gain is right from the first symbols
  function automatic logic [ShiftW-1:0] gear_shift(logic [SettleW-1:0] count);
    logic [ShiftW-1:0] shift;
    shift = '0;
    for (int b = 0; b < SettleW; b++) begin
      if (count[b]) begin
        shift = ShiftW'(b + 1);
      end
    end
    if (shift > ShiftW'(AmpFracW)) begin
      shift = ShiftW'(AmpFracW);
    end
    return shift;
  endfunction

  function automatic logic [SymIqW-1:0] magnitude(logic signed [SymIqW-1:0] value);
    logic signed [SymIqW:0] wide;
    wide = value[SymIqW-1] ? -(SymIqW + 1)'(value) : (SymIqW + 1)'(value);
    return wide[SymIqW] ? {SymIqW{1'b1}} : wide[SymIqW-1:0];
  endfunction

  // the channel's loop state is read through the one-hot copies of its channel
  logic                      sym_active;
  logic      [ArmRecipW-1:0] sym_recip;
  logic      [  SettleW-1:0] sym_settle;
  logic      [  ScRateW-1:0] sym_rate;
  logic      [     AmpW-1:0] sym_amp_i;
  logic      [     AmpW-1:0] sym_amp_q;

  pick_set_t                 recip_set;
  pick_set_t                 settle_set;
  pick_set_t                 rate_set;
  pick_set_t                 amp_i_set;
  pick_set_t                 amp_q_set;

  always_comb begin
    recip_set  = '0;
    settle_set = '0;
    rate_set   = '0;
    amp_i_set  = '0;
    amp_q_set  = '0;
    for (int c = 0; c < NumChan; c++) begin
      recip_set[c]  = MathW'(recip[c]);
      settle_set[c] = MathW'(settle_q[c]);
      rate_set[c]   = MathW'(cfg_i[c].demod.sym_rate[RateLsb+:ScRateW]);
      amp_i_set[c]  = MathW'(amp_i_q[c]);
      amp_q_set[c]  = MathW'(amp_q_q[c]);
    end
  end

  assign sym_active = |(sym_sel_i[0] & active);
  assign sym_recip  = ArmRecipW'(pick_hot(PickMax'(sym_sel_i[0]), recip_set));
  assign sym_settle = SettleW'(pick_hot(PickMax'(sym_sel_i[0]), settle_set));
  assign sym_rate   = ScRateW'(pick_hot(PickMax'(sym_sel_i[0]), rate_set));
  assign sym_amp_i  = AmpW'(pick_hot(PickMax'(sym_sel_i[1]), amp_i_set));
  assign sym_amp_q  = AmpW'(pick_hot(PickMax'(sym_sel_i[1]), amp_q_set));

  // one copy of the reciprocal for each of the five products it scales, so
  // synthesis keeps their operand registers apart
  (* keep *)
  always_ff @(posedge clk_i) begin
    recip_q <= {5{sym_recip}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_valid_q <= '0;
      sym_chan_q  <= '0;
    end else begin
      sym_valid_q <= {sym_valid_q[TagLen-1:1], sym_i.valid && sym_active};
      sym_chan_q  <= {sym_chan_q[TagLen-1:1], sym_i.chan};
    end
  end

  always_ff @(posedge clk_i) begin
    q_signed_q  <= sym_i.i[SymIqW-1] ? -(SymIqW + 1)'(sym_i.q) : (SymIqW + 1)'(sym_i.q);
    abs_i_q     <= magnitude(sym_i.i);
    abs_q_q     <= magnitude(sym_i.q);
    h1_i_q      <= sym_i.h1_i;
    h1_q_q      <= sym_i.h1_q;
    h2_i_q      <= sym_i.h2_i;
    h2_q_q      <= sym_i.h2_q;
    amp_i_sel_q <= sym_amp_i;
    amp_q_sel_q <= sym_amp_q;
    amp_shift_q <= gear_shift(sym_settle);
  end

  // ===========================================================================
  // Arm amplitudes and lock indicator
  // ===========================================================================

  logic signed [  AmpW:0]             amp_i_diff_q;
  logic signed [  AmpW:0]             amp_q_diff_q;
  logic        [AmpW-1:0]             amp_i_base_q;
  logic        [AmpW-1:0]             amp_q_base_q;
  logic        [     1:0][AmpFracW:0] amp_diff_hot_q;
  logic        [AmpW-1:0]             amp_i_next;
  logic        [AmpW-1:0]             amp_q_next;
  logic        [AmpW-1:0]             amp_i_new_q;
  logic        [AmpW-1:0]             amp_q_new_q;
  logic        [AmpW+3:0]             lock_on_q;
  logic        [AmpW+3:0]             lock_off_q;
  logic        [AmpW+3:0]             amp_q_x8_q;

  always_ff @(posedge clk_i) begin
    amp_i_diff_q <= $signed({1'b0, abs_i_q, AmpFracW'(0)}) - $signed({1'b0, amp_i_sel_q});
    amp_q_diff_q <= $signed({1'b0, abs_q_q, AmpFracW'(0)}) - $signed({1'b0, amp_q_sel_q});
    amp_i_base_q <= amp_i_sel_q;
    amp_q_base_q <= amp_q_sel_q;
    amp_i_new_q  <= amp_i_next;
    amp_q_new_q  <= amp_q_next;
    lock_on_q    <= ((AmpW + 4)'(amp_i_new_q) << 2) + (AmpW + 4)'(amp_i_new_q);
    lock_off_q   <= ((AmpW + 4)'(amp_i_new_q) << 3) - (AmpW + 4)'(amp_i_new_q);
    amp_q_x8_q   <= (AmpW + 4)'(amp_q_new_q) << 3;
  end

  // The filter shift is held one-hot, in a copy for each arm, so the shift
  // ahead of the filter adder is a single AND-OR level.
  function automatic logic signed [AmpW:0] shift_hot(logic signed [AmpW:0] value,
                                                     logic [AmpFracW:0] hot);
    logic signed [AmpW:0] result;
    logic signed [AmpW:0] shifted;
    result = '0;
    for (int s = 0; s <= AmpFracW; s++) begin
      // shifted alone, because an unsigned AND would make the shift logical
      shifted = value >>> s;
      result |= shifted & {(AmpW + 1) {hot[s]}};
    end
    return result;
  endfunction

  (* keep *)
  always_ff @(posedge clk_i) begin
    amp_diff_hot_q <= {2{(AmpFracW + 1)'(1) << amp_shift_q}};
  end

  assign amp_i_next = AmpW'($signed(
      {1'b0, amp_i_base_q}
  ) + shift_hot(
      amp_i_diff_q, amp_diff_hot_q[0]
  ));
  assign amp_q_next = AmpW'($signed(
      {1'b0, amp_q_base_q}
  ) + shift_hot(
      amp_q_diff_q, amp_diff_hot_q[1]
  ));

  for (genvar c = 0; c < NumChan; c++) begin : g_amp
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        amp_i_q[c] <= '0;
        amp_q_q[c] <= '0;
      end else if (!active[c]) begin
        amp_i_q[c] <= '0;
        amp_q_q[c] <= '0;
      end else if (sym_valid_q[2] && (sym_chan_q[2] == ChanW'(c))) begin
        amp_i_q[c] <= amp_i_next;
        amp_q_q[c] <= amp_q_next;
      end
    end

    // set below 5/8 and cleared above 7/8 of the in-phase amplitude
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_q[c]   <= 1'b0;
        coarse_q[c] <= 1'b1;
        settle_q[c] <= '0;
      end else if (!active[c]) begin
        lock_q[c]   <= 1'b0;
        coarse_q[c] <= 1'b1;
        settle_q[c] <= '0;
      end else if (sym_valid_q[4] && (sym_chan_q[4] == ChanW'(c))) begin
        coarse_q[c] <= amp_q_x8_q >= lock_off_q;
        if (!(&settle_q[c])) begin
          settle_q[c] <= settle_q[c] + SettleW'(1);
        end
        if (!lock_q[c] && (&settle_q[c]) && (amp_q_x8_q < lock_on_q)) begin
          lock_q[c] <= 1'b1;
        end else if (lock_q[c] && (amp_q_x8_q > lock_off_q)) begin
          lock_q[c] <= 1'b0;
        end
      end
    end
  end

  assign lock_o = lock_q;

  // ===========================================================================
  // Costas and half-symbol frequency errors
  // ===========================================================================

  logic signed [ ErrProdW-1:0] err_prod;
  logic signed [HalfProdW-1:0] h1_i_norm;
  logic signed [HalfProdW-1:0] h1_q_norm;
  logic signed [HalfProdW-1:0] h2_i_norm;
  logic signed [HalfProdW-1:0] h2_q_norm;

  tg_mul #(
      .AW    (SymIqW + 1),
      .BW    (ArmRecipW + 1),
      .Stages(MulLat)
  ) u_mul_err (
      .clk_i(clk_i),
      .a_i  (q_signed_q),
      .b_i  ({1'b0, recip_q[0]}),
      .p_o  (err_prod)
  );

  tg_mul #(
      .AW    (SymIqW),
      .BW    (ArmRecipW + 1),
      .Stages(MulLat)
  ) u_mul_h1_i (
      .clk_i(clk_i),
      .a_i  (h1_i_q),
      .b_i  ({1'b0, recip_q[1]}),
      .p_o  (h1_i_norm)
  );

  tg_mul #(
      .AW    (SymIqW),
      .BW    (ArmRecipW + 1),
      .Stages(MulLat)
  ) u_mul_h1_q (
      .clk_i(clk_i),
      .a_i  (h1_q_q),
      .b_i  ({1'b0, recip_q[2]}),
      .p_o  (h1_q_norm)
  );

  tg_mul #(
      .AW    (SymIqW),
      .BW    (ArmRecipW + 1),
      .Stages(MulLat)
  ) u_mul_h2_i (
      .clk_i(clk_i),
      .a_i  (h2_i_q),
      .b_i  ({1'b0, recip_q[3]}),
      .p_o  (h2_i_norm)
  );

  tg_mul #(
      .AW    (SymIqW),
      .BW    (ArmRecipW + 1),
      .Stages(MulLat)
  ) u_mul_h2_q (
      .clk_i(clk_i),
      .a_i  (h2_q_q),
      .b_i  ({1'b0, recip_q[4]}),
      .p_o  (h2_q_norm)
  );

  logic signed [ErrW-1:0] err4_q;
  logic signed [ArmHalfW-1:0] h1_i_n_q;
  logic signed [ArmHalfW-1:0] h1_q_n_q;
  logic signed [ArmHalfW-1:0] h2_i_n_q;
  logic signed [ArmHalfW-1:0] h2_q_n_q;

  always_ff @(posedge clk_i) begin
    err4_q   <= ErrW'(sat_limit(MathW'(err_prod >>> ErrShift), MathW'(ErrLimit)));
    h1_i_n_q <= ArmHalfW'(sat_sym(MathW'(h1_i_norm >>> HalfShift), ArmHalfW));
    h1_q_n_q <= ArmHalfW'(sat_sym(MathW'(h1_q_norm >>> HalfShift), ArmHalfW));
    h2_i_n_q <= ArmHalfW'(sat_sym(MathW'(h2_i_norm >>> HalfShift), ArmHalfW));
    h2_q_n_q <= ArmHalfW'(sat_sym(MathW'(h2_q_norm >>> HalfShift), ArmHalfW));
  end

  // Im(h2 conj(h1)) does not depend on the data, which is the same in both halves
  logic signed [CrossProdW-1:0] cross_a;
  logic signed [CrossProdW-1:0] cross_b;

  tg_mul #(
      .AW    (ArmHalfW),
      .BW    (ArmHalfW),
      .Stages(MulLat)
  ) u_mul_cross_a (
      .clk_i(clk_i),
      .a_i  (h1_i_n_q),
      .b_i  (h2_q_n_q),
      .p_o  (cross_a)
  );

  tg_mul #(
      .AW    (ArmHalfW),
      .BW    (ArmHalfW),
      .Stages(MulLat)
  ) u_mul_cross_b (
      .clk_i(clk_i),
      .a_i  (h1_q_n_q),
      .b_i  (h2_i_n_q),
      .p_o  (cross_b)
  );

  logic signed [  ErrW-1:0] err5_q;
  logic signed [  ErrW-1:0] err6_q;
  logic signed [  ErrW-1:0] err7_q;
  logic signed [  ErrW-1:0] err8_q;
  logic signed [CrossW-1:0] cross7_q;
  logic signed [CrossW-1:0] cross_scaled;
  logic signed [  ErrW-1:0] freq_err8_q;

  assign cross_scaled = cross7_q >>> CrossShift;

  always_ff @(posedge clk_i) begin
    err5_q <= err4_q;
    err6_q <= err5_q;
    err7_q <= err6_q;
    err8_q <= err7_q;
    cross7_q <= CrossW'(cross_a) - CrossW'(cross_b);
    freq_err8_q <= ErrW'(sat_limit(MathW'(cross_scaled), MathW'(FreqLimit)));
  end

  // ===========================================================================
  // Loop filter
  // ===========================================================================

  logic        [    ScRateW-1:0] rate_q      [7:1];
  logic signed [UpdateProdW-1:0] update_err;
  logic signed [UpdateProdW-1:0] update_freq;

  // the symbol rate per sample turns per-symbol gains into NCO units
  always_ff @(posedge clk_i) begin
    rate_q[1] <= sym_rate;
    for (int s = 2; s <= 7; s++) begin
      rate_q[s] <= rate_q[s-1];
    end
  end

  // the two products of the rate take it from copies of the last stage
  logic [1:0][ScRateW-1:0] rate_mul_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    rate_mul_q <= {2{rate_q[7]}};
  end

  tg_mul #(
      .AW    (ErrW),
      .BW    (ScRateW + 1),
      .Stages(MulLat)
  ) u_mul_update_err (
      .clk_i(clk_i),
      .a_i  (err8_q),
      .b_i  ({1'b0, rate_mul_q[0]}),
      .p_o  (update_err)
  );

  tg_mul #(
      .AW    (ErrW),
      .BW    (ScRateW + 1),
      .Stages(MulLat)
  ) u_mul_update_freq (
      .clk_i(clk_i),
      .a_i  (freq_err8_q),
      .b_i  ({1'b0, rate_mul_q[1]}),
      .p_o  (update_freq)
  );

  function automatic logic signed [ScFreqW-1:0] sat_add(logic signed [ScFreqW-1:0] a,
                                                        logic signed [ScFreqW-1:0] b);
    logic signed [ScFreqW:0] sum;
    sum = (ScFreqW + 1)'(a) + (ScFreqW + 1)'(b);
    return ScFreqW'(sat_full(MathW'(sum), ScFreqW));
  endfunction

  logic                      lock10;
  logic        [ PhaseW-1:0] step9_q;
  logic signed [ScFreqW-1:0] freq_int_sel_q;
  logic signed [ScFreqW-1:0] ki_term;
  logic signed [ScFreqW-1:0] kf_term;
  logic signed [ScFreqW-1:0] freq_sum11_q;
  logic signed [ScFreqW-1:0] kf11_q;
  logic signed [ScFreqW-1:0] freq_sum12_q;

  assign lock10 = lock_q[sym_chan_q[10]];
  assign ki_term = lock10 ? ScFreqW'(update_err) >>> KiNarrowRight : ScFreqW'(update_err) <<< KiWideShift;
  // the FLL stops once the arms separate, because its noise would keep the wide loop from locking
  assign kf_term = (lock10 || !coarse_q[sym_chan_q[10]]) ? '0 : ScFreqW'(update_freq) <<< KfShift;

  always_ff @(posedge clk_i) begin
    step9_q        <= lock_q[sym_chan_q[8]] ? PhaseW'(err8_q) << KpNarrowShift
                    : PhaseW'(err8_q) << KpWideShift;
    freq_int_sel_q <= freq_int_q[sym_chan_q[9]];
    freq_sum11_q <= sat_add(freq_int_sel_q, ki_term);
    kf11_q <= kf_term;
    freq_sum12_q <= sat_add(freq_sum11_q, kf11_q);
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_freq
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        freq_int_q[c] <= '0;
      end else if (!active[c]) begin
        freq_int_q[c] <= '0;
      end else if (sym_valid_q[12] && (sym_chan_q[12] == ChanW'(c))) begin
        freq_int_q[c] <= freq_sum12_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_q[c]     <= '0;
        step_seq_q[c] <= 1'b0;
      end else if (!active[c]) begin
        step_q[c]     <= '0;
        step_seq_q[c] <= 1'b0;
      end else if (sym_valid_q[9] && (sym_chan_q[9] == ChanW'(c))) begin
        step_q[c]     <= step9_q;
        step_seq_q[c] <= !step_seq_q[c];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_inputs;
  assign unused_inputs = ^{sym_i.timing_lock, sym_i.t_end, rate_q[1], cross_scaled[CrossW-1:ErrW]};

  `TG_ASSERT_KNOWN(a_tel_valid_known, tel_o.valid)
  `TG_ASSERT_KNOWN(a_lock_known, lock_o)
  `TG_ASSERT_NEXT(a_inactive_zero_phase, pm_i.valid && !active[pm_i.chan], nco_phase_q == '0)
  `TG_ASSERT(a_sel_matches, sel_i == {SubcSelCopies{NumChan'(1) << pm_i.chan}})
  `TG_ASSERT(a_mix_copies, mix_value_q == {2{data_q[SinCosLat].value}})
  `TG_ASSERT_IMPL(a_amp_shift_hot, sym_valid_q[2], $onehot(amp_diff_hot_q[0])
                  && (amp_diff_hot_q[1] == amp_diff_hot_q[0]))
  `TG_ASSERT_IMPL(a_lock_only_active, |lock_o, |active)
  `TG_ASSERT_IMPL(a_rate_range, sym_i.valid && active[sym_i.chan],
                  cfg_i[sym_i.chan].demod.sym_rate[SymRateW-1:RateLsb+ScRateW] == '0)
  `TG_ASSERT_IMPL(a_advance_no_overlap, in_tag_q.valid,
                  !(advance_valid_q && advance_chan_q == in_tag_q.chan))
  `TG_ASSERT_IMPL(
      a_symbols_apart, sym_valid_q[9],
      !(sym_valid_q[10] && sym_chan_q[10] == sym_chan_q[9]) && !(sym_valid_q[11] && sym_chan_q[11] == sym_chan_q[9]) && !(sym_valid_q[12] && sym_chan_q[12] == sym_chan_q[9]))

endmodule
