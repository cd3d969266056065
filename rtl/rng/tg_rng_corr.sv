// -----------------------------------------------------------------------------
// tg_rng_corr.sv : tone NCOs, mixer and epoch sums of one lane
// -----------------------------------------------------------------------------

module tg_rng_corr
  import tg_pkg::*;
#(
    parameter int unsigned AccW      = 41,
    parameter int unsigned LaneTones = 4,
    parameter int unsigned FirstTone = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input pm_sample_t                                           pm_i,
    input logic       [NumTone-1:0][NumChan-1:0][ToneFreqW-1:0] freq_i,

    output logic                  close_valid_o,
    output logic [     ChanW-1:0] close_chan_o,
    output logic [     ToneW-1:0] close_tone_o,
    output logic [      AccW-1:0] close_re_o,
    output logic [      AccW-1:0] close_im_o,
    output logic                  epoch_valid_o,
    output logic [     ChanW-1:0] epoch_chan_o,
    output logic [     ToneW-1:0] epoch_tone_o,
    output logic [TonePhaseW-1:0] epoch_nco_o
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
  localparam int unsigned SlotW = (LaneTones > 1) ? $clog2(LaneTones) : 1;

  typedef struct packed {
    logic                  valid;
    logic [ChanW-1:0]      chan;
    logic [SlotW-1:0]      slot;
    logic                  epoch;
    logic signed [PmW-1:0] value;
  } tag_t;

  // ===========================================================================
  // Tone sequencing
  // ===========================================================================

  // A sample is mixed with the lane's tones on consecutive cycles, one tone a
  // cycle, so the lane needs the next sample no earlier than LaneTones cycles
  // later. The channel stream gives one sample a slot.
  logic        [ChanW-1:0] sample_chan_q;
  logic                    sample_epoch_q;
  logic signed [  PmW-1:0] sample_value_q;
  logic        [SlotW-1:0] slot_q;
  logic                    busy_q;
  tag_t                    current;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_chan_q  <= '0;
      sample_epoch_q <= 1'b0;
      sample_value_q <= '0;
      slot_q         <= '0;
      busy_q         <= 1'b0;
    end else if (pm_i.valid) begin
      sample_chan_q  <= pm_i.chan;
      sample_epoch_q <= pm_i.epoch;
      sample_value_q <= pm_i.value;
      slot_q         <= SlotW'(1);
      busy_q         <= (LaneTones > 1);
    end else if (busy_q) begin
      slot_q <= slot_q + SlotW'(1);
      busy_q <= (slot_q != SlotW'(LaneTones - 1));
    end
  end

  always_comb begin
    current = '0;
    if (pm_i.valid) begin
      current.valid = 1'b1;
      current.chan  = pm_i.chan;
      current.epoch = pm_i.epoch;
      current.value = pm_i.value;
    end else begin
      current.valid = busy_q;
      current.chan  = sample_chan_q;
      current.slot  = slot_q;
      current.epoch = sample_epoch_q;
      current.value = sample_value_q;
    end
  end

  // ===========================================================================
  // Tone NCO
  // ===========================================================================

  logic [     NumChan-1:0][LaneTones-1:0][TonePhaseW-1:0] nco_q;
  logic [  TonePhaseW-1:0]                                nco;
  logic [   ToneFreqW-1:0]                                freq;
  logic [       ToneW-1:0]                                tone;
  logic [SinCosPhaseW-1:0]                                sc_phase_q;
  tag_t [        TagLat:1]                                tag_q;

  // The aided frequencies of the later tones are taken with the sample, so
  // every tone of a sample uses the frequencies of the same cycle.
  logic [   ToneFreqW-1:0]                                later_freq;

  if (LaneTones > 1) begin : g_freq_hold
    logic [LaneTones-1:1][ToneFreqW-1:0] freq_q;

    always_ff @(posedge clk_i) begin
      if (pm_i.valid) begin
        for (int j = 1; j < LaneTones; j++) begin
          freq_q[j] <= freq_i[FirstTone+j][pm_i.chan];
        end
      end
    end

    always_comb begin
      later_freq = freq_q[1];
      for (int j = 2; j < LaneTones; j++) begin
        if (slot_q == SlotW'(j)) begin
          later_freq = freq_q[j];
        end
      end
    end
  end else begin : g_freq_direct
    assign later_freq = '0;
  end

  assign tone = ToneW'(FirstTone) + ToneW'(current.slot);
  assign nco  = nco_q[current.chan][current.slot];
  assign freq = pm_i.valid ? freq_i[FirstTone][pm_i.chan] : later_freq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[TagLat-1:1], current};
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_nco_chan
    for (genvar s = 0; s < LaneTones; s++) begin : g_nco_tone
      logic we;

      assign we = current.valid && current.chan == ChanW'(c) && current.slot == SlotW'(s);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          nco_q[c][s] <= '0;
        end else if (we) begin
          nco_q[c][s] <= nco + freq;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sc_phase_q <= nco[TonePhaseW-1-:SinCosPhaseW];
  end

  assign epoch_valid_o = current.valid && current.epoch;
  assign epoch_chan_o  = current.chan;
  assign epoch_tone_o  = tone;
  assign epoch_nco_o   = nco;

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

  // The accumulator is read in one cycle and written back in the next. The
  // same sum comes round again only with the channel's next sample, 16 cycles
  // later.
  logic        [NumChan-1:0][LaneTones-1:0][AccW-1:0] acc_re_q;
  logic        [NumChan-1:0][LaneTones-1:0][AccW-1:0] acc_im_q;
  tag_t                                               read_tag_q;
  logic signed [  TermW-1:0]                          read_term_re_q;
  logic signed [  TermW-1:0]                          read_term_im_q;
  logic        [   AccW-1:0]                          read_acc_re_q;
  logic        [   AccW-1:0]                          read_acc_im_q;
  logic        [   AccW-1:0]                          sum_re;
  logic        [   AccW-1:0]                          sum_im;

  assign unused_term_value = ^{term_tag_q.value, read_tag_q.value};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q <= '0;
    end else begin
      read_tag_q <= term_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_term_re_q <= term_re_q;
    read_term_im_q <= term_im_q;
    read_acc_re_q  <= acc_re_q[term_tag_q.chan][term_tag_q.slot];
    read_acc_im_q  <= acc_im_q[term_tag_q.chan][term_tag_q.slot];
  end

  // the flagged sample starts the next sum
  assign sum_re = read_tag_q.epoch ? AccW'(read_term_re_q) : read_acc_re_q + AccW'(read_term_re_q);
  assign sum_im = read_tag_q.epoch ? AccW'(read_term_im_q) : read_acc_im_q + AccW'(read_term_im_q);

  for (genvar c = 0; c < NumChan; c++) begin : g_acc_chan
    for (genvar s = 0; s < LaneTones; s++) begin : g_acc_tone
      logic we;

      assign we = read_tag_q.valid && read_tag_q.chan == ChanW'(c) && read_tag_q.slot == SlotW'(s);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          acc_re_q[c][s] <= '0;
          acc_im_q[c][s] <= '0;
        end else if (we) begin
          acc_re_q[c][s] <= sum_re;
          acc_im_q[c][s] <= sum_im;
        end
      end
    end
  end

  assign close_valid_o = read_tag_q.valid && read_tag_q.epoch;
  assign close_chan_o  = read_tag_q.chan;
  assign close_tone_o  = ToneW'(FirstTone) + ToneW'(read_tag_q.slot);
  assign close_re_o    = read_acc_re_q;
  assign close_im_o    = read_acc_im_q;

  `TG_ASSERT_KNOWN(a_close_known, close_valid_o)
  `TG_ASSERT_IMPL(a_epoch_with_valid, pm_i.epoch, pm_i.valid)
  `TG_ASSERT_IMPL(a_sample_spacing, pm_i.valid, !busy_q)

endmodule
