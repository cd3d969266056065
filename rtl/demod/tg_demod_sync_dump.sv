// -----------------------------------------------------------------------------
// tg_demod_sync_dump.sv : timing phase and half-symbol integrate-and-dump
// -----------------------------------------------------------------------------

module tg_demod_sync_dump
  import tg_pkg::*;
  import tg_demod_pkg::*;
  import tg_math_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input tel_sample_t                              tel_i,
    input logic        [  TimeW-1:0]                time_i,
    input logic        [NumChan-1:0]                run_i,
    input logic        [NumChan-1:0][    LeadW-1:0] lead_i,
    input logic        [NumChan-1:0][   RecipW-1:0] recip_i,
    input logic        [NumChan-1:0][SymPhaseW-1:0] inc_i,
    input logic        [NumChan-1:0]                lock_i,

    output sym_iq_t                                 sym_o,
    output logic    [SymSelCopies-1:0][NumChan-1:0] sym_sel_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned AccW = 32;
  localparam int unsigned IndexW = 32;
  localparam int unsigned IncW = SymPhaseW;
  localparam int unsigned PowLeadW = 6;
  localparam int unsigned MulW = 18;
  localparam int unsigned ProdW = 2 * MulW;
  localparam int unsigned IndexOffset = ChanLatency + TelDelay;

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
      s0_valid_q <= tel_i.valid && run_i[tel_i.chan];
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

  // copies of the sample's channel for the phase, the increment and the
  // rate fields of the state read
  logic [2:0][ChanW-1:0] s0_sel_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    s0_sel_q <= {3{tel_i.chan}};
  end

  always_ff @(posedge clk_i) begin
    s1_chan_q  <= s0_chan_q;
    s1_re_q    <= s0_re_q;
    s1_im_q    <= s0_im_q;
    s1_phase_q <= phase_q[s0_sel_q[0]];
    s1_inc_q   <= inc_i[s0_sel_q[1]];
    s1_half_q  <= half_q[s0_sel_q[2]];
    s1_lead_q  <= lead_i[s0_sel_q[2]];
    s1_recip_q <= recip_i[s0_sel_q[2]];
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
      end else if (!run_i[c]) begin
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
      end else if (!run_i[c]) begin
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
      s9_valid_q <= s8_valid_q && s8_wrap_q && run_i[s8_chan_q];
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
    s11_re_q   <= HalfW'(sat_sym(MathW'(s10_round_re_q >>> s10_shift_q), HalfW));
    s11_im_q   <= HalfW'(sat_sym(MathW'(s10_round_im_q >>> s10_shift_q), HalfW));
  end

  // ===========================================================================
  // Symbol assembly
  // ===========================================================================

  logic signed [NumChan-1:0][HalfW-1:0] h1_re_q;
  logic signed [NumChan-1:0][HalfW-1:0] h1_im_q;
  logic        [NumChan-1:0]            h1_we;
  logic                                 sym_valid_q;
  sym_iq_t                              sym_q;

  for (genvar c = 0; c < NumChan; c++) begin : g_h1
    assign h1_we[c] = s11_valid_q && !s11_half_q && (s11_chan_q == ChanW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        h1_re_q[c] <= '0;
        h1_im_q[c] <= '0;
      end else if (!run_i[c]) begin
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
      sym_valid_q <= s11_valid_q && s11_half_q && run_i[s11_chan_q];
    end
  end

  always_ff @(posedge clk_i) begin
    sym_q <= '{
        valid: 1'b1,
        chan: s11_chan_q,
        timing_lock: lock_i[s11_chan_q],
        i: SymIqW'($signed(h1_re_q[s11_chan_q])) + SymIqW'(s11_re_q),
        q: SymIqW'($signed(h1_im_q[s11_chan_q])) + SymIqW'(s11_im_q),
        h1_i: SymIqW'($signed(h1_re_q[s11_chan_q])),
        h1_q: SymIqW'($signed(h1_im_q[s11_chan_q])),
        h2_i: SymIqW'(s11_re_q),
        h2_q: SymIqW'(s11_im_q),
        t_end: s11_end_q
    };
  end

  // one-hot copies of the symbol's channel, one per group of per-channel
  // reads behind sym_o, kept apart by the flow
  logic [SymSelCopies-1:0][NumChan-1:0] sym_sel_q;

  for (genvar k = 0; k < SymSelCopies; k++) begin : g_sym_sel
    (* keep *)
    always_ff @(posedge clk_i) begin
      sym_sel_q[k] <= NumChan'(1) << s11_chan_q;
    end
  end

  assign sym_sel_o = sym_sel_q;

  always_comb begin
    sym_o       = sym_q;
    sym_o.valid = sym_valid_q;
  end

  logic unused_bits;

  assign unused_bits = ^{
          tel_i.epoch,
          time_i[TimeW-1:IndexW],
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

  `TG_ASSERT_NEXT(a_tel_slot_spacing, tel_i.valid, !tel_i.valid)
  `TG_ASSERT_IMPL(a_inc_nonzero, s1_valid_q, s1_inc_q != '0)
  `TG_ASSERT_IMPL(a_sym_halves, sym_o.valid,
                  (sym_o.i == sym_o.h1_i + sym_o.h2_i) && (sym_o.q == sym_o.h1_q + sym_o.h2_q))
  `TG_ASSERT_NEXT(a_sym_spacing, sym_o.valid, !sym_o.valid)
  `TG_ASSERT(a_s0_copies, s0_sel_q == {3{s0_chan_q}})
  `TG_ASSERT_IMPL(a_sym_sel, sym_o.valid, sym_sel_o == {SymSelCopies{NumChan'(1) << sym_o.chan}})

endmodule
