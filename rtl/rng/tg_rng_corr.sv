// -----------------------------------------------------------------------------
// tg_rng_corr.sv : tone NCO, mixer and epoch sums
// -----------------------------------------------------------------------------

module tg_rng_corr
  import tg_pkg::*;
#(
    parameter int unsigned AccW = 41
) (
    input logic clk_i,
    input logic rst_ni,

    input pm_sample_t                              pm_i,
    input logic       [NumChan-1:0][ToneFreqW-1:0] freq_i,

    output logic                               close_valid_o,
    output logic [  ChanW-1:0]                 close_chan_o,
    output logic [   AccW-1:0]                 close_re_o,
    output logic [   AccW-1:0]                 close_im_o,
    output logic [NumChan-1:0][TonePhaseW-1:0] epoch_nco_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned MulLat = 2;
  localparam int unsigned TagLat = SinCosLat + 1;
  localparam int unsigned ProdW = PmW + SinCosW;
  localparam int unsigned TermW = ProdW - SinCosW + 2;
  localparam int unsigned TermShift = SinCosW - 1;

  typedef struct packed {
    logic                  valid;
    logic [ChanW-1:0]      chan;
    logic                  epoch;
    logic signed [PmW-1:0] value;
  } tag_t;

  // ===========================================================================
  // Tone NCO
  // ===========================================================================

  logic [     NumChan-1:0][TonePhaseW-1:0] nco_q;
  logic [     NumChan-1:0][TonePhaseW-1:0] epoch_nco_q;
  logic [SinCosPhaseW-1:0]                 sc_phase_q;
  tag_t [        TagLat:1]                 tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_q       <= '0;
      epoch_nco_q <= '0;
      tag_q       <= '0;
    end else begin
      tag_q <= {tag_q[TagLat-1:1], pm_i};
      if (pm_i.valid) begin
        nco_q[pm_i.chan] <= nco_q[pm_i.chan] + freq_i[pm_i.chan];
        if (pm_i.epoch) begin
          epoch_nco_q[pm_i.chan] <= nco_q[pm_i.chan];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sc_phase_q <= nco_q[pm_i.chan][TonePhaseW-1-:SinCosPhaseW];
  end

  // ===========================================================================
  // Mixer
  // ===========================================================================

  logic signed [SinCosW-1:0] sin_val;
  logic signed [SinCosW-1:0] cos_val;
  logic signed [  ProdW-1:0] prod_cos;
  logic signed [  ProdW-1:0] prod_sin;
  tag_t        [   MulLat:1] mix_tag_q;

  tg_sincos u_sincos (
      .clk_i  (clk_i),
      .phase_i(sc_phase_q),
      .sin_o  (sin_val),
      .cos_o  (cos_val)
  );

  tg_mul #(
      .AW    (PmW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_cos (
      .clk_i(clk_i),
      .a_i  (tag_q[TagLat].value),
      .b_i  (cos_val),
      .p_o  (prod_cos)
  );

  tg_mul #(
      .AW    (PmW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_sin (
      .clk_i(clk_i),
      .a_i  (tag_q[TagLat].value),
      .b_i  (sin_val),
      .p_o  (prod_sin)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mix_tag_q <= '0;
    end else begin
      mix_tag_q <= {mix_tag_q[MulLat-1:1], tag_q[TagLat]};
    end
  end

  // ===========================================================================
  // Round
  // ===========================================================================

  logic signed [ProdW-1:0] round_cos;
  logic signed [ProdW-1:0] round_sin;
  logic signed [TermW-1:0] term_re_q;
  logic signed [TermW-1:0] term_im_q;
  tag_t                    term_tag_q;
  logic                    unused_round;
  logic                    unused_term_value;

  assign round_cos    = (prod_cos + ProdW'(1 << (TermShift - 1))) >>> TermShift;
  assign round_sin    = (prod_sin + ProdW'(1 << (TermShift - 1))) >>> TermShift;
  assign unused_round = ^{round_cos[ProdW-1:TermW], round_sin[ProdW-1:TermW]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_tag_q <= '0;
    end else begin
      term_tag_q <= mix_tag_q[MulLat];
    end
  end

  always_ff @(posedge clk_i) begin
    term_re_q <= round_cos[TermW-1:0];
    term_im_q <= -round_sin[TermW-1:0];
  end

  // ===========================================================================
  // Epoch accumulation
  // ===========================================================================

  logic        [NumChan-1:0][AccW-1:0] acc_re_q;
  logic        [NumChan-1:0][AccW-1:0] acc_im_q;
  logic                                close_valid_q;
  logic        [  ChanW-1:0]           close_chan_q;
  logic signed [   AccW-1:0]           close_re_q;
  logic signed [   AccW-1:0]           close_im_q;
  logic        [  ChanW-1:0]           term_chan;

  assign term_chan         = term_tag_q.chan;
  assign unused_term_value = ^term_tag_q.value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_re_q      <= '0;
      acc_im_q      <= '0;
      close_valid_q <= 1'b0;
      close_chan_q  <= '0;
      close_re_q    <= '0;
      close_im_q    <= '0;
    end else begin
      close_valid_q <= 1'b0;
      if (term_tag_q.valid) begin
        if (term_tag_q.epoch) begin
          close_valid_q       <= 1'b1;
          close_chan_q        <= term_chan;
          close_re_q          <= acc_re_q[term_chan];
          close_im_q          <= acc_im_q[term_chan];
          acc_re_q[term_chan] <= AccW'(term_re_q);
          acc_im_q[term_chan] <= AccW'(term_im_q);
        end else begin
          acc_re_q[term_chan] <= acc_re_q[term_chan] + AccW'(term_re_q);
          acc_im_q[term_chan] <= acc_im_q[term_chan] + AccW'(term_im_q);
        end
      end
    end
  end

  assign close_valid_o = close_valid_q;
  assign close_chan_o  = close_chan_q;
  assign close_re_o    = close_re_q;
  assign close_im_o    = close_im_q;
  assign epoch_nco_o   = epoch_nco_q;

  `TG_ASSERT_KNOWN(a_close_known, close_valid_o)
  `TG_ASSERT_IMPL(a_epoch_with_valid, pm_i.epoch, pm_i.valid)

endmodule
