// -----------------------------------------------------------------------------
// tg_demod_sync.sv : symbol synchronizer shared by the four channels
// -----------------------------------------------------------------------------

module tg_demod_sync
  import tg_pkg::*;
  import tg_demod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input tel_sample_t                             tel_i,
    input logic        [NumChan-1:0]               active_i,
    input logic        [NumChan-1:0][SymRateW-1:0] rate_i,
    input logic        [  TimeW-1:0]               time_i,

    output sym_iq_t               sym_o,
    output logic    [NumChan-1:0] lock_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned AccW = 32;
  localparam int unsigned IndexW = 32;
  localparam int unsigned IncW = SymPhaseW;
  localparam int unsigned OffW = SymPhaseW;
  localparam int unsigned PowW = 36;
  localparam int unsigned PowLeadW = 6;
  localparam int unsigned ErrW = 18;
  localparam int unsigned ErrFrac = 16;
  localparam int unsigned MidW = HalfW + 1;
  localparam int unsigned DiffW = SymIqW + 1;
  localparam int unsigned MulW = 18;
  localparam int unsigned ProdW = 2 * MulW;
  localparam int unsigned ShiftW = 56;
  localparam int unsigned StartupLog2 = 8;
  localparam int unsigned LoopStartLog2 = 4;
  localparam int unsigned PowFastShift = 4;
  localparam int unsigned LockShift = 8;
  localparam int unsigned LockEnterShift = 2;
  localparam int unsigned LockLeaveShift = 3;
  localparam int unsigned PropShiftAcq = 5;
  localparam int unsigned PropShiftTrack = 7;
  localparam int unsigned IntShiftAcq = 10;
  localparam int unsigned IntShiftTrack = 14;
  localparam int unsigned IntLimitShift = 7;
  localparam int unsigned IndexOffset = ChanLatency + TelDelay;
  localparam int unsigned DivSteps = RecipW + 1;
  localparam int unsigned DivCountW = 5;
  localparam int unsigned RemW = RecipW + 2;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [LeadW-1:0] rate_lead(logic [SymRateW-1:0] value);
    logic [LeadW-1:0] lead;
    lead = '0;
    for (int b = 0; b < SymRateW; b++) begin
      if (value[b]) lead = LeadW'(b);
    end
    return lead;
  endfunction

  function automatic logic [PowLeadW-1:0] pow_lead(logic signed [PowW-1:0] value);
    logic [PowLeadW-1:0] lead;
    lead = '0;
    for (int b = 0; b < PowW - 1; b++) begin
      if (value[b]) lead = PowLeadW'(b);
    end
    return lead;
  endfunction

  function automatic logic signed [HalfW-1:0] sat_half(logic signed [AccW-1:0] value);
    if (value > AccW'(2 ** (HalfW - 1) - 1)) begin
      return {1'b0, {(HalfW - 1) {1'b1}}};
    end else if (value < -AccW'(2 ** (HalfW - 1) - 1)) begin
      return {1'b1, {(HalfW - 2) {1'b0}}, 1'b1};
    end
    return value[HalfW-1:0];
  endfunction

  function automatic logic signed [ErrW-1:0] sat_err(logic signed [ShiftW-1:0] value);
    if (value > ShiftW'(2 ** (ErrW - 1) - 1)) begin
      return {1'b0, {(ErrW - 1) {1'b1}}};
    end else if (value < -ShiftW'(2 ** (ErrW - 1) - 1)) begin
      return {1'b1, {(ErrW - 2) {1'b0}}, 1'b1};
    end
    return value[ErrW-1:0];
  endfunction

  // ===========================================================================
  // Rate words and reciprocals
  // ===========================================================================

  // A slow divider refreshes each channel's mantissa reciprocal in turn, so
  // a new rate word takes effect within about 90 cycles.
  div_state_e                               div_state_q;
  logic       [    ChanW-1:0]               div_chan_q;
  logic       [ SymRateW-1:0]               div_word_q;
  logic       [    LeadW-1:0]               div_lead_q;
  logic                                     div_ok_q;
  logic       [      MantW:0]               div_norm_q;
  logic       [     RemW-1:0]               div_rem_q;
  logic       [     RecipW:0]               div_quot_q;
  logic       [DivCountW-1:0]               div_count_q;
  logic       [     RemW-1:0]               div_rem_next;
  logic       [ SymRateW-1:0]               div_shifted;
  logic       [    LeadW-1:0]               div_lead;
  logic       [  NumChan-1:0]               div_we;

  logic       [  NumChan-1:0][SymRateW-1:0] word_q;
  logic       [  NumChan-1:0][   LeadW-1:0] lead_q;
  logic       [  NumChan-1:0][  RecipW-1:0] recip_q;
  logic       [  NumChan-1:0][   MantW-1:0] mant_q;
  logic       [  NumChan-1:0]               rate_ok_q;

  assign div_lead     = rate_lead(rate_i[div_chan_q]);
  assign div_shifted  = div_word_q << (LeadW'(SymRateW - 1) - div_lead_q);
  assign div_rem_next = div_rem_q << 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_state_q <= DivLoad;
      div_chan_q  <= '0;
      div_word_q  <= '0;
      div_lead_q  <= '0;
      div_ok_q    <= 1'b0;
      div_norm_q  <= '0;
      div_rem_q   <= '0;
      div_quot_q  <= '0;
      div_count_q <= '0;
    end else begin
      unique case (div_state_q)
        DivLoad: begin
          div_word_q  <= rate_i[div_chan_q];
          div_lead_q  <= div_lead;
          div_state_q <= DivNorm;
        end

        DivNorm: begin
          div_ok_q    <= (div_lead_q >= LeadW'(RateLeadMin)) && (div_lead_q <= LeadW'(RateLeadMax));
          div_norm_q  <= div_shifted[SymRateW-1-:MantW+1];
          div_rem_q   <= RemW'(1) << (RecipW - 1);
          div_quot_q  <= '0;
          div_count_q <= DivCountW'(DivSteps - 1);
          div_state_q <= DivStep;
        end

        DivStep: begin
          if (div_rem_next >= RemW'(div_norm_q)) begin
            div_rem_q  <= div_rem_next - RemW'(div_norm_q);
            div_quot_q <= {div_quot_q[RecipW-1:0], 1'b1};
          end else begin
            div_rem_q  <= div_rem_next;
            div_quot_q <= {div_quot_q[RecipW-1:0], 1'b0};
          end
          div_count_q <= div_count_q - DivCountW'(1);
          if (div_count_q == '0) begin
            div_state_q <= DivWrite;
          end
        end

        default: begin
          div_chan_q  <= div_chan_q + ChanW'(1);
          div_state_q <= DivLoad;
        end
      endcase
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_rate
    assign div_we[c] = (div_state_q == DivWrite) && (div_chan_q == ChanW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        word_q[c]    <= '0;
        lead_q[c]    <= '0;
        recip_q[c]   <= '0;
        mant_q[c]    <= '0;
        rate_ok_q[c] <= 1'b0;
      end else if (div_we[c]) begin
        word_q[c]    <= div_word_q;
        lead_q[c]    <= div_lead_q;
        recip_q[c]   <= div_quot_q[RecipW] ? {RecipW{1'b1}} : div_quot_q[RecipW-1:0];
        mant_q[c]    <= div_norm_q[MantW:1];
        rate_ok_q[c] <= div_ok_q;
      end
    end
  end

  // ===========================================================================
  // Channel activity
  // ===========================================================================

  // A new rate word restarts the channel for one cycle, so no increment of the
  // old word is used with the new scale.
  logic [NumChan-1:0] run;
  logic [NumChan-1:0] rate_change;

  for (genvar c = 0; c < NumChan; c++) begin : g_change
    assign rate_change[c] = div_we[c] && (div_word_q != word_q[c]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run <= '0;
    end else begin
      run <= active_i & rate_ok_q & ~rate_change;
    end
  end

  // ===========================================================================
  // Sample pipeline: input and operand select
  // ===========================================================================

  logic                     s0_valid_q;
  logic        [ ChanW-1:0] s0_chan_q;
  logic signed [   CsW-1:0] s0_re_q;
  logic signed [   CsW-1:0] s0_im_q;
  logic        [IndexW-1:0] s0_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= tel_i.valid && run[tel_i.chan];
    end
  end

  always_ff @(posedge clk_i) begin
    s0_chan_q <= tel_i.chan;
    s0_re_q   <= tel_i.re;
    s0_im_q   <= tel_i.im;
    s0_time_q <= time_i[IndexW-1:0];
  end

  logic        [  NumChan-1:0][SymPhaseW-1:0] phase_q;
  logic        [  NumChan-1:0]                half_q;
  logic        [  NumChan-1:0][     IncW-1:0] inc_q;

  logic                                       s1_valid_q;
  logic        [    ChanW-1:0]                s1_chan_q;
  logic signed [      CsW-1:0]                s1_re_q;
  logic signed [      CsW-1:0]                s1_im_q;
  logic        [SymPhaseW-1:0]                s1_phase_q;
  logic        [     IncW-1:0]                s1_inc_q;
  logic                                       s1_half_q;
  logic        [    LeadW-1:0]                s1_lead_q;
  logic        [   RecipW-1:0]                s1_recip_q;
  logic        [   IndexW-1:0]                s1_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_chan_q  <= s0_chan_q;
    s1_re_q    <= s0_re_q;
    s1_im_q    <= s0_im_q;
    s1_phase_q <= phase_q[s0_chan_q];
    s1_inc_q   <= inc_q[s0_chan_q];
    s1_half_q  <= half_q[s0_chan_q];
    s1_lead_q  <= lead_q[s0_chan_q];
    s1_recip_q <= recip_q[s0_chan_q];
    s1_index_q <= s0_time_q - IndexW'(IndexOffset + 4 * 32'(s0_chan_q));
  end

  // ===========================================================================
  // Sample pipeline: timing NCO
  // ===========================================================================

  logic        [  SymPhaseW:0] phase_sum;
  logic                        s2_valid_q;
  logic        [    ChanW-1:0] s2_chan_q;
  logic signed [      CsW-1:0] s2_re_q;
  logic signed [      CsW-1:0] s2_im_q;
  logic        [SymPhaseW-1:0] s2_phase_q;
  logic                        s2_wrap_q;
  logic                        s2_half_q;
  logic        [    LeadW-1:0] s2_lead_q;
  logic        [   RecipW-1:0] s2_recip_q;
  logic        [   IndexW-1:0] s2_index_q;
  logic        [  NumChan-1:0] phase_we;

  assign phase_sum = {1'b0, s1_phase_q} + {1'b0, s1_inc_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_chan_q  <= s1_chan_q;
    s2_re_q    <= s1_re_q;
    s2_im_q    <= s1_im_q;
    s2_phase_q <= phase_sum[SymPhaseW-1:0];
    s2_wrap_q <= phase_sum[SymPhaseW];
    s2_half_q  <= s1_half_q;
    s2_lead_q  <= s1_lead_q;
    s2_recip_q <= s1_recip_q;
    s2_index_q <= s1_index_q;
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_phase
    assign phase_we[c] = s1_valid_q && (s1_chan_q == ChanW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[c] <= '0;
        half_q[c]  <= 1'b0;
      end else if (!run[c]) begin
        phase_q[c] <= '0;
        half_q[c]  <= 1'b0;
      end else if (phase_we[c]) begin
        phase_q[c] <= phase_sum[SymPhaseW-1:0];
        half_q[c]  <= s1_half_q ^ phase_sum[SymPhaseW];
      end
    end
  end

  // ===========================================================================
  // Sample pipeline: boundary fraction
  // ===========================================================================

  // The wrapped phase over the increment is the part of the sample after the
  // boundary. The nominal word stands in for the increment, which the loop
  // moves by a few percent at most, so no divide by the increment is needed.
  localparam int unsigned FracLat = 2;
  localparam int unsigned SplitLat = 2;
  localparam int unsigned SplitProdW = CsW + FracW + 1;

  typedef struct packed {
    logic                  valid;
    logic [ChanW-1:0]      chan;
    logic signed [CsW-1:0] re;
    logic signed [CsW-1:0] im;
    logic                  wrap;
    logic                  half;
    logic [LeadW-1:0]      lead;
    logic [IndexW-1:0]     index;
  } smp_tag_t;

  logic        [     SymPhaseW-1:0] frac_shifted;
  logic signed [          MulW-1:0] frac_num;
  logic signed [         ProdW-1:0] frac_prod;
  logic        [         FracW-1:0] frac;
  smp_tag_t                         s2_tag;
  smp_tag_t    [FracLat+SplitLat:1] smp_tag_q;
  smp_tag_t                         frac_tag;
  smp_tag_t                         split_tag;

  assign frac_shifted = s2_phase_q >> (PowLeadW'(s2_lead_q) + PowLeadW'(2));
  assign frac_num = s2_wrap_q ? MulW'({1'b0, frac_shifted[FracW:0]}) : '0;

  assign s2_tag = '{
          valid: s2_valid_q,
          chan: s2_chan_q,
          re: s2_re_q,
          im: s2_im_q,
          wrap: s2_wrap_q,
          half: s2_half_q,
          lead: s2_lead_q,
          index: s2_index_q
      };

  tg_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Stages(FracLat)
  ) u_mul_frac (
      .clk_i(clk_i),
      .a_i  (frac_num),
      .b_i  (MulW'({1'b0, s2_recip_q})),
      .p_o  (frac_prod)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smp_tag_q <= '0;
    end else begin
      smp_tag_q <= {smp_tag_q[FracLat+SplitLat-1:1], s2_tag};
    end
  end

  assign frac_tag = smp_tag_q[FracLat];
  assign split_tag = smp_tag_q[FracLat+SplitLat];

  // the fraction can pass 1 by the loop's share of the increment
  assign frac = (frac_prod[ProdW-1:FracW] > (ProdW - FracW)'(2 ** FracW - 1)) ? '1 :
      frac_prod[2*FracW-1:FracW];

  // ===========================================================================
  // Sample pipeline: split of the boundary sample
  // ===========================================================================

  logic signed [SplitProdW-1:0] after_re_prod;
  logic signed [SplitProdW-1:0] after_im_prod;
  logic        [    IndexW-1:0] frac_index_q;
  logic        [    IndexW-1:0] split_end_q;

  tg_mul #(
      .AW    (CsW),
      .BW    (FracW + 1),
      .Stages(SplitLat)
  ) u_mul_split_re (
      .clk_i(clk_i),
      .a_i  (frac_tag.re),
      .b_i  ({1'b0, frac}),
      .p_o  (after_re_prod)
  );

  tg_mul #(
      .AW    (CsW),
      .BW    (FracW + 1),
      .Stages(SplitLat)
  ) u_mul_split_im (
      .clk_i(clk_i),
      .a_i  (frac_tag.im),
      .b_i  ({1'b0, frac}),
      .p_o  (after_im_prod)
  );

  // boundary in ADC samples, back from the end of its channel-stream sample
  localparam int unsigned SubW = 5;

  logic [SubW:0] frac_samples_q;

  always_ff @(posedge clk_i) begin
    frac_samples_q <= ((SubW + 1)'(frac[FracW-1-:SubW]) + (SubW + 1)'(1)) >> 1;
    frac_index_q   <= frac_tag.index;
    split_end_q    <= frac_index_q - IndexW'(frac_samples_q);
  end

  // ===========================================================================
  // Sample pipeline: half-symbol accumulation
  // ===========================================================================

  logic signed [NumChan-1:0][AccW-1:0] acc_re_q;
  logic signed [NumChan-1:0][AccW-1:0] acc_im_q;

  logic                                s7_valid_q;
  logic        [  ChanW-1:0]           s7_chan_q;
  logic                                s7_wrap_q;
  logic                                s7_half_q;
  logic        [  LeadW-1:0]           s7_lead_q;
  logic        [ IndexW-1:0]           s7_end_q;
  logic signed [    CsW-1:0]           s7_re_q;
  logic signed [    CsW-1:0]           s7_im_q;
  logic signed [    CsW-1:0]           s7_after_re_q;
  logic signed [    CsW-1:0]           s7_after_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= split_tag.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s7_chan_q     <= split_tag.chan;
    s7_wrap_q     <= split_tag.wrap;
    s7_half_q     <= split_tag.half;
    s7_lead_q     <= split_tag.lead;
    s7_end_q      <= split_end_q;
    s7_re_q       <= split_tag.re;
    s7_im_q       <= split_tag.im;
    s7_after_re_q <= CsW'((after_re_prod + SplitProdW'(2 ** (FracW - 1))) >>> FracW);
    s7_after_im_q <= CsW'((after_im_prod + SplitProdW'(2 ** (FracW - 1))) >>> FracW);
  end

  logic                     s8_valid_q;
  logic        [ ChanW-1:0] s8_chan_q;
  logic                     s8_wrap_q;
  logic                     s8_half_q;
  logic        [ LeadW-1:0] s8_lead_q;
  logic        [IndexW-1:0] s8_end_q;
  logic signed [   CsW-1:0] s8_re_q;
  logic signed [   CsW-1:0] s8_im_q;
  logic signed [   CsW-1:0] s8_after_re_q;
  logic signed [   CsW-1:0] s8_after_im_q;
  logic signed [     CsW:0] s8_before_re_q;
  logic signed [     CsW:0] s8_before_im_q;
  logic signed [  AccW-1:0] s8_acc_re_q;
  logic signed [  AccW-1:0] s8_acc_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid_q <= 1'b0;
    end else begin
      s8_valid_q <= s7_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s8_chan_q      <= s7_chan_q;
    s8_wrap_q      <= s7_wrap_q;
    s8_half_q      <= s7_half_q;
    s8_lead_q      <= s7_lead_q;
    s8_end_q       <= s7_end_q;
    s8_re_q        <= s7_re_q;
    s8_im_q        <= s7_im_q;
    s8_after_re_q  <= s7_after_re_q;
    s8_after_im_q  <= s7_after_im_q;
    s8_before_re_q <= (CsW + 1)'(s7_re_q) - (CsW + 1)'(s7_after_re_q);
    s8_before_im_q <= (CsW + 1)'(s7_im_q) - (CsW + 1)'(s7_after_im_q);
    s8_acc_re_q    <= acc_re_q[s7_chan_q];
    s8_acc_im_q    <= acc_im_q[s7_chan_q];
  end

  // the ending half takes the part before the boundary, the next half the rest
  logic signed [   AccW-1:0] acc_re_next;
  logic signed [   AccW-1:0] acc_im_next;
  logic        [NumChan-1:0] acc_we;

  assign acc_re_next = s8_wrap_q ? AccW'(s8_after_re_q) : s8_acc_re_q + AccW'(s8_re_q);
  assign acc_im_next = s8_wrap_q ? AccW'(s8_after_im_q) : s8_acc_im_q + AccW'(s8_im_q);

  for (genvar c = 0; c < NumChan; c++) begin : g_acc
    assign acc_we[c] = s8_valid_q && (s8_chan_q == ChanW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_re_q[c] <= '0;
        acc_im_q[c] <= '0;
      end else if (!run[c]) begin
        acc_re_q[c] <= '0;
        acc_im_q[c] <= '0;
      end else if (acc_we[c]) begin
        acc_re_q[c] <= acc_re_next;
        acc_im_q[c] <= acc_im_next;
      end
    end
  end

  // ===========================================================================
  // Sample pipeline: half-symbol scale
  // ===========================================================================

  logic                     s9_valid_q;
  logic        [ ChanW-1:0] s9_chan_q;
  logic                     s9_half_q;
  logic        [ LeadW-1:0] s9_shift_q;
  logic        [IndexW-1:0] s9_end_q;
  logic signed [  AccW-1:0] s9_total_re_q;
  logic signed [  AccW-1:0] s9_total_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s9_valid_q <= 1'b0;
    end else begin
      s9_valid_q <= s8_valid_q && s8_wrap_q && run[s8_chan_q];
    end
  end

  always_ff @(posedge clk_i) begin
    s9_chan_q     <= s8_chan_q;
    s9_half_q     <= s8_half_q;
    s9_shift_q    <= LeadW'(SymRateW) - s8_lead_q;
    s9_end_q      <= s8_end_q;
    s9_total_re_q <= s8_acc_re_q + AccW'(s8_before_re_q);
    s9_total_im_q <= s8_acc_im_q + AccW'(s8_before_im_q);
  end

  logic                     s10_valid_q;
  logic        [ ChanW-1:0] s10_chan_q;
  logic                     s10_half_q;
  logic        [ LeadW-1:0] s10_shift_q;
  logic        [IndexW-1:0] s10_end_q;
  logic signed [  AccW-1:0] s10_round_re_q;
  logic signed [  AccW-1:0] s10_round_im_q;
  logic        [  AccW-1:0] round_bias;

  assign round_bias = AccW'(1) << (s9_shift_q - LeadW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s10_valid_q <= 1'b0;
    end else begin
      s10_valid_q <= s9_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s10_chan_q     <= s9_chan_q;
    s10_half_q     <= s9_half_q;
    s10_shift_q    <= s9_shift_q;
    s10_end_q      <= s9_end_q;
    s10_round_re_q <= s9_total_re_q + $signed(round_bias);
    s10_round_im_q <= s9_total_im_q + $signed(round_bias);
  end

  logic                     s11_valid_q;
  logic        [ ChanW-1:0] s11_chan_q;
  logic                     s11_half_q;
  logic        [IndexW-1:0] s11_end_q;
  logic signed [ HalfW-1:0] s11_re_q;
  logic signed [ HalfW-1:0] s11_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s11_valid_q <= 1'b0;
    end else begin
      s11_valid_q <= s10_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s11_chan_q <= s10_chan_q;
    s11_half_q <= s10_half_q;
    s11_end_q  <= s10_end_q;
    s11_re_q   <= sat_half(s10_round_re_q >>> s10_shift_q);
    s11_im_q   <= sat_half(s10_round_im_q >>> s10_shift_q);
  end

  // ===========================================================================
  // Symbol assembly
  // ===========================================================================

  logic signed [NumChan-1:0][HalfW-1:0] h1_re_q;
  logic signed [NumChan-1:0][HalfW-1:0] h1_im_q;
  logic        [NumChan-1:0]            h1_we;
  logic        [NumChan-1:0]            lock_q;
  logic                                 sym_valid_q;
  sym_iq_t                              sym_q;

  for (genvar c = 0; c < NumChan; c++) begin : g_h1
    assign h1_we[c] = s11_valid_q && !s11_half_q && (s11_chan_q == ChanW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        h1_re_q[c] <= '0;
        h1_im_q[c] <= '0;
      end else if (!run[c]) begin
        h1_re_q[c] <= '0;
        h1_im_q[c] <= '0;
      end else if (h1_we[c]) begin
        h1_re_q[c] <= s11_re_q;
        h1_im_q[c] <= s11_im_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_valid_q <= 1'b0;
    end else begin
      sym_valid_q <= s11_valid_q && s11_half_q && run[s11_chan_q];
    end
  end

  always_ff @(posedge clk_i) begin
    sym_q <= '{
        valid: 1'b1,
        chan: s11_chan_q,
        timing_lock: lock_q[s11_chan_q],
        i: SymIqW'($signed(h1_re_q[s11_chan_q])) + SymIqW'(s11_re_q),
        q: SymIqW'($signed(h1_im_q[s11_chan_q])) + SymIqW'(s11_im_q),
        h1_i: SymIqW'($signed(h1_re_q[s11_chan_q])),
        h1_q: SymIqW'($signed(h1_im_q[s11_chan_q])),
        h2_i: SymIqW'(s11_re_q),
        h2_q: SymIqW'(s11_im_q),
        t_end: s11_end_q
    };
  end

  always_comb begin
    sym_o       = sym_q;
    sym_o.valid = sym_valid_q;
  end

  // ===========================================================================
  // Loop pipeline: Gardner terms
  // ===========================================================================

  logic signed [NumChan-1:0][     SymIqW-1:0] y_re_q;
  logic signed [NumChan-1:0][     SymIqW-1:0] y_im_q;
  logic signed [NumChan-1:0][     SymIqW-1:0] h2_re_q;
  logic signed [NumChan-1:0][     SymIqW-1:0] h2_im_q;
  logic        [NumChan-1:0][StartupLog2-1:0] start_q;
  logic        [NumChan-1:0]                  prev_we;

  logic                                       l1_valid_q;
  logic        [  ChanW-1:0]                  l1_chan_q;
  logic                                       l1_go_q;
  logic                                       l1_settled_q;
  logic signed [   MidW-1:0]                  l1_mid_re_q;
  logic signed [   MidW-1:0]                  l1_mid_im_q;
  logic signed [  DiffW-1:0]                  l1_diff_re_q;
  logic signed [  DiffW-1:0]                  l1_diff_im_q;
  logic signed [ SymIqW-1:0]                  l1_y_re_q;
  logic signed [ SymIqW-1:0]                  l1_y_im_q;

  for (genvar c = 0; c < NumChan; c++) begin : g_prev
    assign prev_we[c] = sym_valid_q && (sym_q.chan == ChanW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        y_re_q[c]  <= '0;
        y_im_q[c]  <= '0;
        h2_re_q[c] <= '0;
        h2_im_q[c] <= '0;
        start_q[c] <= '0;
      end else if (!run[c]) begin
        y_re_q[c]  <= '0;
        y_im_q[c]  <= '0;
        h2_re_q[c] <= '0;
        h2_im_q[c] <= '0;
        start_q[c] <= '0;
      end else if (prev_we[c]) begin
        y_re_q[c]  <= sym_q.i;
        y_im_q[c]  <= sym_q.q;
        h2_re_q[c] <= sym_q.h2_i;
        h2_im_q[c] <= sym_q.h2_q;
        if (start_q[c] != '1) begin
          start_q[c] <= start_q[c] + StartupLog2'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q <= 1'b0;
    end else begin
      l1_valid_q <= sym_valid_q;
    end
  end

  // middle integral from the middle of the previous symbol to this one's
  always_ff @(posedge clk_i) begin
    l1_chan_q    <= sym_q.chan;
    l1_go_q      <= start_q[sym_q.chan][StartupLog2-1:LoopStartLog2] != '0;
    l1_settled_q <= start_q[sym_q.chan] == '1;
    l1_mid_re_q  <= MidW'($signed(h2_re_q[sym_q.chan])) + MidW'(sym_q.h1_i);
    l1_mid_im_q  <= MidW'($signed(h2_im_q[sym_q.chan])) + MidW'(sym_q.h1_q);
    l1_diff_re_q <= DiffW'(sym_q.i) - DiffW'($signed(y_re_q[sym_q.chan]));
    l1_diff_im_q <= DiffW'(sym_q.q) - DiffW'($signed(y_im_q[sym_q.chan]));
    l1_y_re_q    <= sym_q.i;
    l1_y_im_q    <= sym_q.q;
  end

  localparam int unsigned TermLat = 2;

  logic signed [ProdW-1:0] md_re;
  logic signed [ProdW-1:0] md_im;
  logic signed [ProdW-1:0] yy_re;
  logic signed [ProdW-1:0] yy_im;
  logic signed [ProdW-1:0] mm_re;
  logic signed [ProdW-1:0] mm_im;

  tg_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Stages(TermLat)
  ) u_mul_md_re (
      .clk_i(clk_i),
      .a_i  (MulW'(l1_mid_re_q)),
      .b_i  (MulW'(l1_diff_re_q)),
      .p_o  (md_re)
  );

  tg_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Stages(TermLat)
  ) u_mul_md_im (
      .clk_i(clk_i),
      .a_i  (MulW'(l1_mid_im_q)),
      .b_i  (MulW'(l1_diff_im_q)),
      .p_o  (md_im)
  );

  tg_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Stages(TermLat)
  ) u_mul_yy_re (
      .clk_i(clk_i),
      .a_i  (MulW'(l1_y_re_q)),
      .b_i  (MulW'(l1_y_re_q)),
      .p_o  (yy_re)
  );

  tg_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Stages(TermLat)
  ) u_mul_yy_im (
      .clk_i(clk_i),
      .a_i  (MulW'(l1_y_im_q)),
      .b_i  (MulW'(l1_y_im_q)),
      .p_o  (yy_im)
  );

  tg_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Stages(TermLat)
  ) u_mul_mm_re (
      .clk_i(clk_i),
      .a_i  (MulW'(l1_mid_re_q)),
      .b_i  (MulW'(l1_mid_re_q)),
      .p_o  (mm_re)
  );

  tg_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Stages(TermLat)
  ) u_mul_mm_im (
      .clk_i(clk_i),
      .a_i  (MulW'(l1_mid_im_q)),
      .b_i  (MulW'(l1_mid_im_q)),
      .p_o  (mm_im)
  );

  logic [TermLat:1]            term_valid_q;
  logic [TermLat:1][ChanW-1:0] term_chan_q;
  logic [TermLat:1]            term_go_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= '0;
      term_chan_q  <= '0;
      term_go_q    <= '0;
    end else begin
      term_valid_q <= {term_valid_q[TermLat-1:1], l1_valid_q};
      term_chan_q  <= {term_chan_q[TermLat-1:1], l1_chan_q};
      term_go_q    <= {term_go_q[TermLat-1:1], l1_go_q};
    end
  end

  logic                    l4_valid_q;
  logic        [ChanW-1:0] l4_chan_q;
  logic                    l4_go_q;
  logic signed [ PowW-1:0] l4_err_q;
  logic signed [ PowW-1:0] l4_pow_y_q;
  logic signed [ PowW-1:0] l4_pow_mid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l4_valid_q <= 1'b0;
    end else begin
      l4_valid_q <= term_valid_q[TermLat];
    end
  end

  always_ff @(posedge clk_i) begin
    l4_chan_q    <= term_chan_q[TermLat];
    l4_go_q      <= term_go_q[TermLat];
    l4_err_q     <= PowW'(md_re) + PowW'(md_im);
    l4_pow_y_q   <= PowW'(yy_re) + PowW'(yy_im);
    l4_pow_mid_q <= PowW'(mm_re) + PowW'(mm_im);
  end

  // ===========================================================================
  // Loop pipeline: power filters and normalized error
  // ===========================================================================

  logic signed [NumChan-1:0][    PowW-1:0] pow_fast_q;
  logic signed [NumChan-1:0][    PowW-1:0] pow_slow_q;
  logic signed [NumChan-1:0][    PowW-1:0] diff_slow_q;
  logic        [NumChan-1:0][PowLeadW-1:0] pow_lead_q;

  logic                                    l5_valid_q;
  logic        [  ChanW-1:0]               l5_chan_q;
  logic signed [   PowW-1:0]               l5_fast_q;
  logic signed [   PowW-1:0]               l5_slow_q;
  logic signed [   PowW-1:0]               l5_diff_slow_q;
  logic signed [   PowW-1:0]               l5_fast_step_q;
  logic signed [   PowW-1:0]               l5_slow_step_q;
  logic signed [   PowW-1:0]               l5_lock_step_q;
  logic signed [   ErrW-1:0]               l5_err_q;
  logic signed [ ShiftW-1:0]               err_scaled;

  assign err_scaled = (ShiftW'(l4_err_q) <<< ErrFrac) >>> pow_lead_q[l4_chan_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l5_valid_q <= 1'b0;
    end else begin
      l5_valid_q <= l4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    l5_chan_q      <= l4_chan_q;
    l5_fast_q      <= $signed(pow_fast_q[l4_chan_q]);
    l5_slow_q      <= $signed(pow_slow_q[l4_chan_q]);
    l5_diff_slow_q <= $signed(diff_slow_q[l4_chan_q]);
    l5_fast_step_q <= l4_pow_y_q - $signed(pow_fast_q[l4_chan_q]);
    l5_slow_step_q <= l4_pow_y_q - $signed(pow_slow_q[l4_chan_q]);
    l5_lock_step_q <= l4_pow_y_q - l4_pow_mid_q;
    l5_err_q       <= l4_go_q ? sat_err(err_scaled) : '0;
  end

  logic                      l6_valid_q;
  logic        [  ChanW-1:0] l6_chan_q;
  logic signed [   PowW-1:0] l6_fast_q;
  logic signed [   PowW-1:0] l6_diff_slow_q;
  logic signed [   PowW-1:0] l6_lock_step_q;
  logic signed [   PowW-1:0] fast_next;
  logic signed [   PowW-1:0] slow_next;
  logic        [NumChan-1:0] pow_we;

  assign fast_next = l5_fast_q + (l5_fast_step_q >>> PowFastShift);
  assign slow_next = l5_slow_q + (l5_slow_step_q >>> LockShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l6_valid_q <= 1'b0;
    end else begin
      l6_valid_q <= l5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    l6_chan_q      <= l5_chan_q;
    l6_fast_q      <= l5_fast_q;
    l6_diff_slow_q <= l5_diff_slow_q;
    l6_lock_step_q <= l5_lock_step_q - l5_diff_slow_q;
  end

  logic signed [   PowW-1:0] diff_next;
  logic        [NumChan-1:0] diff_we;

  assign diff_next = l6_diff_slow_q + (l6_lock_step_q >>> LockShift);

  // The error of the next symbol is normalized by the power held before this
  // one. A power that already holds this symbol correlates with the next
  // error through y_(k-1) and shifts the lock point at low SNR.

  for (genvar c = 0; c < NumChan; c++) begin : g_pow
    assign pow_we[c]  = l5_valid_q && (l5_chan_q == ChanW'(c));
    assign diff_we[c] = l6_valid_q && (l6_chan_q == ChanW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pow_fast_q[c]  <= '0;
        pow_slow_q[c]  <= '0;
        diff_slow_q[c] <= '0;
        pow_lead_q[c]  <= '0;
      end else if (!run[c]) begin
        pow_fast_q[c]  <= '0;
        pow_slow_q[c]  <= '0;
        diff_slow_q[c] <= '0;
        pow_lead_q[c]  <= '0;
      end else begin
        if (pow_we[c]) begin
          pow_fast_q[c] <= fast_next;
          pow_slow_q[c] <= slow_next;
        end
        if (diff_we[c]) begin
          diff_slow_q[c] <= diff_next;
          pow_lead_q[c]  <= pow_lead(l6_fast_q);
        end
      end
    end
  end

  // ===========================================================================
  // Loop pipeline: timing lock with hysteresis
  // ===========================================================================

  localparam int unsigned SettleLat = 6;

  logic               l7_valid_q;
  logic [  ChanW-1:0] l7_chan_q;
  logic               lock_next;
  logic [NumChan-1:0] lock_we;
  logic [SettleLat:1] settled_q;

  // lock waits for the slow filters to fill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[SettleLat-1:1], l1_settled_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l7_valid_q <= 1'b0;
      l7_chan_q  <= '0;
    end else begin
      l7_valid_q <= l6_valid_q;
      l7_chan_q  <= l6_chan_q;
    end
  end

  assign lock_next = settled_q[SettleLat] && (lock_q[l7_chan_q] ? ($signed(
      diff_slow_q[l7_chan_q]
  ) >= ($signed(
      pow_slow_q[l7_chan_q]
  ) >>> LockLeaveShift)) : ($signed(
      diff_slow_q[l7_chan_q]
  ) > ($signed(
      pow_slow_q[l7_chan_q]
  ) >>> LockEnterShift)));

  // ===========================================================================
  // Loop pipeline: rate correction
  // ===========================================================================

  localparam int unsigned RateLat = 2;

  logic signed [   ProdW-1:0] rate_prod;
  logic signed [  ShiftW-1:0] rate_prod_ext;
  logic        [PowLeadW-1:0] prop_shift;
  logic        [PowLeadW-1:0] int_shift;

  tg_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Stages(RateLat)
  ) u_mul_rate (
      .clk_i(clk_i),
      .a_i  (l5_err_q),
      .b_i  (MulW'({1'b0, mant_q[l5_chan_q]})),
      .p_o  (rate_prod)
  );

  // both gains narrow once the lock indicator is set
  assign rate_prod_ext = ShiftW'(rate_prod) <<< ErrFrac;
  assign prop_shift = PowLeadW'(2 * ErrFrac - 1) - PowLeadW'(lead_q[l7_chan_q]) +
      (lock_q[l7_chan_q] ? PowLeadW'(PropShiftTrack) : PowLeadW'(PropShiftAcq));
  assign int_shift = PowLeadW'(2 * ErrFrac - 1) - PowLeadW'(lead_q[l7_chan_q]) +
      (lock_q[l7_chan_q] ? PowLeadW'(IntShiftTrack) : PowLeadW'(IntShiftAcq));

  logic                    l8_valid_q;
  logic        [ChanW-1:0] l8_chan_q;
  logic signed [ OffW-1:0] l8_prop_q;
  logic signed [ OffW-1:0] l8_int_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l8_valid_q <= 1'b0;
    end else begin
      l8_valid_q <= l7_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    l8_chan_q     <= l7_chan_q;
    l8_prop_q     <= OffW'(rate_prod_ext >>> prop_shift);
    l8_int_step_q <= OffW'(rate_prod_ext >>> int_shift);
  end

  logic signed [NumChan-1:0][OffW-1:0] integ_q;

  logic                                l9_valid_q;
  logic        [  ChanW-1:0]           l9_chan_q;
  logic signed [   OffW-1:0]           l9_prop_q;
  logic signed [     OffW:0]           l9_sum_q;
  logic signed [     OffW:0]           l9_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l9_valid_q <= 1'b0;
    end else begin
      l9_valid_q <= l8_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    l9_chan_q  <= l8_chan_q;
    l9_prop_q  <= l8_prop_q;
    l9_sum_q   <= (OffW + 1)'($signed(integ_q[l8_chan_q])) + (OffW + 1)'(l8_int_step_q);
    l9_limit_q <= (OffW + 1)'(word_q[l8_chan_q]) << IntLimitShift;
  end

  logic signed [   OffW-1:0] integ_next;
  logic        [NumChan-1:0] integ_we;

  always_comb begin
    if (l9_sum_q > l9_limit_q) begin
      integ_next = OffW'(l9_limit_q);
    end else if (l9_sum_q < -l9_limit_q) begin
      integ_next = OffW'(-l9_limit_q);
    end else begin
      integ_next = OffW'(l9_sum_q);
    end
  end

  logic                    l10_valid_q;
  logic        [ChanW-1:0] l10_chan_q;
  logic signed [ OffW-1:0] l10_prop_q;
  logic signed [ OffW-1:0] l10_integ_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l10_valid_q <= 1'b0;
    end else begin
      l10_valid_q <= l9_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    l10_chan_q  <= l9_chan_q;
    l10_prop_q  <= l9_prop_q;
    l10_integ_q <= integ_next;
  end

  logic                    l11_valid_q;
  logic        [ChanW-1:0] l11_chan_q;
  logic signed [ OffW-1:0] l11_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l11_valid_q <= 1'b0;
    end else begin
      l11_valid_q <= l10_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    l11_chan_q   <= l10_chan_q;
    l11_offset_q <= l10_integ_q + l10_prop_q;
  end

  logic [IncW-1:0] inc_next;
  logic [NumChan-1:0] inc_we;

  assign inc_next = (IncW'(word_q[l11_chan_q]) << (SymPhaseExt + 1)) + IncW'(l11_offset_q);

  // ===========================================================================
  // Loop state
  // ===========================================================================

  for (genvar c = 0; c < NumChan; c++) begin : g_loop
    assign lock_we[c]  = l7_valid_q && (l7_chan_q == ChanW'(c));
    assign integ_we[c] = l9_valid_q && (l9_chan_q == ChanW'(c));
    assign inc_we[c]   = l11_valid_q && (l11_chan_q == ChanW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_q[c]  <= 1'b0;
        integ_q[c] <= '0;
        inc_q[c]   <= '0;
      end else if (!run[c]) begin
        lock_q[c]  <= 1'b0;
        integ_q[c] <= '0;
        inc_q[c]   <= IncW'(word_q[c]) << (SymPhaseExt + 1);
      end else begin
        if (lock_we[c]) begin
          lock_q[c] <= lock_next;
        end
        if (integ_we[c]) begin
          integ_q[c] <= integ_next;
        end
        if (inc_we[c]) begin
          inc_q[c] <= inc_next;
        end
      end
    end
  end

  assign lock_o = lock_q;

  logic unused_bits;

  assign unused_bits = ^{
          tel_i.epoch,
          time_i[TimeW-1:IndexW],
          div_shifted[SymRateW-MantW-2:0],
          frac_shifted[SymPhaseW-1:FracW+1],
          frac_prod[FracW-1:0],
          frac_tag.wrap,
          frac_tag.half,
          frac_tag.lead,
          frac_tag.chan,
          frac_tag.valid,
          split_tag.index,
          frac[FracW-SubW-1:0]
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(a_sym_valid_known, sym_o.valid)
  `TG_ASSERT_KNOWN(a_lock_known, lock_o)
  `TG_ASSERT_NEXT(a_tel_slot_spacing, tel_i.valid, !tel_i.valid)
  `TG_ASSERT_IMPL(a_sym_halves, sym_o.valid,
                  (sym_o.i == sym_o.h1_i + sym_o.h2_i) && (sym_o.q == sym_o.h1_q + sym_o.h2_q))
  `TG_ASSERT_NEXT(a_sym_spacing, sym_o.valid, !sym_o.valid)
  `TG_ASSERT_IMPL(a_integ_limit, l10_valid_q, ((OffW + 1)'(l10_integ_q) <= $signed
                  ((OffW + 1)'(word_q[l10_chan_q]) << IntLimitShift)
                  ) && ((OffW + 1)'(l10_integ_q) >= -$signed
                  ((OffW + 1)'(word_q[l10_chan_q]) << IntLimitShift)))
  `TG_ASSERT_IMPL(a_inc_nonzero, s1_valid_q, s1_inc_q != '0)
  `TG_ASSERT_INIT(a_phase_width, SymPhaseW > SymRateW + 1)

endmodule
