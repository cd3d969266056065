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

    output sym_iq_t                            sym_o,
    output logic    [        1:0][NumChan-1:0] sym_sel_o,
    output logic    [NumChan-1:0]              lock_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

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
  // Integrate-and-dump
  // ===========================================================================

  logic [NumChan-1:0][SymPhaseW-1:0] inc;
  logic [SymSelCopies-1:0][NumChan-1:0] sym_sel;

  tg_demod_sync_dump u_dump (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tel_i    (tel_i),
      .time_i   (time_i),
      .run_i    (run),
      .lead_i   (lead_q),
      .recip_i  (recip_q),
      .inc_i    (inc),
      .lock_i   (lock_o),
      .sym_o    (sym_o),
      .sym_sel_o(sym_sel)
  );

  assign sym_sel_o = sym_sel[3:2];

  // ===========================================================================
  // Gardner detector and loop
  // ===========================================================================

  tg_demod_sync_loop u_loop (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sym_i (sym_o),
      .sel_i (sym_sel[1:0]),
      .run_i (run),
      .word_i(word_q),
      .lead_i(lead_q),
      .mant_i(mant_q),
      .inc_o (inc),
      .lock_o(lock_o)
  );

  logic unused_bits;

  assign unused_bits = ^div_shifted[SymRateW-MantW-2:0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(a_sym_valid_known, sym_o.valid)
  `TG_ASSERT_ONEHOT0(a_one_rate_write, div_we)
  `TG_ASSERT_IMPL(
      a_rate_ok_lead, div_we != '0,
      !div_ok_q || ((div_lead_q >= LeadW'(RateLeadMin)) && (div_lead_q <= LeadW'(RateLeadMax))))
  `TG_ASSERT_INIT(a_phase_width, SymPhaseW > SymRateW + 1)

endmodule
