// -----------------------------------------------------------------------------
// tg_rng_corr.sv : tone NCOs, mixer and epoch sums of one lane
// -----------------------------------------------------------------------------

module tg_rng_corr
  import tg_pkg::*;
  import tg_math_pkg::*;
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
  localparam int unsigned NcoLat = 2;
  localparam int unsigned TagLat = SinCosLat + NcoLat;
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
  // Input
  // ===========================================================================

  // The sample is registered here with one-hot channel copies, one per tone
  // frequency select and one for the sample hold, so that no select bit
  // drives more than one operand.
  logic        [    ChanW-1:0]              pm_chan_q;
  logic                                     pm_epoch_q;
  logic signed [      PmW-1:0]              pm_value_q;
  logic        [LaneTones-1:0][NumChan-1:0] pm_hot_q;
  logic        [LaneTones-1:0]              pm_valid_q;
  logic                                     pm_hold_q;

  for (genvar j = 0; j < LaneTones; j++) begin : g_pm_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pm_valid_q[j] <= 1'b0;
        pm_hot_q[j]   <= '0;
      end else begin
        pm_valid_q[j] <= pm_i.valid;
        for (int c = 0; c < NumChan; c++) begin
          pm_hot_q[j][c] <= pm_i.chan == ChanW'(c);
        end
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_hold_q <= 1'b0;
    end else begin
      pm_hold_q <= pm_i.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_chan_q  <= '0;
      pm_epoch_q <= 1'b0;
      pm_value_q <= '0;
    end else begin
      pm_chan_q  <= pm_i.chan;
      pm_epoch_q <= pm_i.epoch;
      pm_value_q <= pm_i.value;
    end
  end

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
    end else if (pm_hold_q) begin
      sample_chan_q  <= pm_chan_q;
      sample_epoch_q <= pm_epoch_q;
      sample_value_q <= pm_value_q;
      slot_q         <= SlotW'(1);
      busy_q         <= (LaneTones > 1);
    end else if (busy_q) begin
      slot_q <= slot_q + SlotW'(1);
      busy_q <= (slot_q != SlotW'(LaneTones - 1));
    end
  end

  always_comb begin
    current = '0;
    if (pm_hold_q) begin
      current.valid = 1'b1;
      current.chan  = pm_chan_q;
      current.epoch = pm_epoch_q;
      current.value = pm_value_q;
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

  // The phase is read in the cycle after its sample and written back in the
  // next, from registered one-hot selects. The same phase comes round again
  // only with the channel's next sample, a slot later at the earliest.
  localparam int unsigned NumEntry = NumChan * LaneTones;

  logic      [  NumEntry-1:0][TonePhaseW-1:0] nco_q;
  logic      [  NumEntry-1:0]                 read_sel_q;
  logic      [  NumEntry-1:0]                 write_sel_q;
  logic      [TonePhaseW-1:0]                 read_nco;
  logic      [TonePhaseW-1:0]                 read_nco_q;
  logic      [ ToneFreqW-1:0]                 freq;
  logic      [ ToneFreqW-1:0]                 freq_q;
  logic      [ ToneFreqW-1:0]                 read_freq_q;
  logic      [ ToneFreqW-1:0]                 first_freq;
  tag_t      [      TagLat:1]                 tag_q;

  // The aided frequencies of the later tones are taken with the sample, so
  // every tone of a sample uses the frequencies of the same cycle.
  logic      [ ToneFreqW-1:0]                 later_freq;

  pick_set_t                                  first_set;

  always_comb begin
    first_set = '0;
    for (int c = 0; c < NumChan; c++) begin
      first_set[c] = MathW'(freq_i[FirstTone][c]);
    end
  end

  assign first_freq = ToneFreqW'(pick_hot(PickMax'(pm_hot_q[0]), first_set));

  if (LaneTones > 1) begin : g_freq_hold
    logic [LaneTones-1:1][ToneFreqW-1:0] hold_q;

    for (genvar j = 1; j < LaneTones; j++) begin : g_tone
      logic      [ToneFreqW-1:0] pick;
      pick_set_t                 freq_set;

      always_comb begin
        freq_set = '0;
        for (int c = 0; c < NumChan; c++) begin
          freq_set[c] = MathW'(freq_i[FirstTone+j][c]);
        end
      end

      assign pick = ToneFreqW'(pick_hot(PickMax'(pm_hot_q[j]), freq_set));

      always_ff @(posedge clk_i) begin
        if (pm_valid_q[j]) begin
          hold_q[j] <= pick;
        end
      end
    end

    always_comb begin
      later_freq = hold_q[1];
      for (int j = 2; j < LaneTones; j++) begin
        if (slot_q == SlotW'(j)) begin
          later_freq = hold_q[j];
        end
      end
    end
  end else begin : g_freq_direct
    assign later_freq = '0;
  end

  assign freq = pm_valid_q[0] ? first_freq : later_freq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[TagLat-1:1], current};
    end
  end

  tg_rng_select #(
      .NumSlot(LaneTones),
      .SlotW  (SlotW)
  ) u_read_sel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(current.valid),
      .chan_i (current.chan),
      .slot_i (current.slot),
      .hot_o  (read_sel_q)
  );

  // write select, one cycle behind
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_sel_q <= '0;
    end else begin
      write_sel_q <= read_sel_q;
    end
  end

  pick_set_t nco_set;

  always_comb begin
    nco_set = '0;
    for (int e = 0; e < NumEntry; e++) begin
      nco_set[e] = MathW'(nco_q[e]);
    end
  end

  assign read_nco = TonePhaseW'(pick_hot(PickMax'(read_sel_q), nco_set));

  always_ff @(posedge clk_i) begin
    freq_q      <= freq;
    read_freq_q <= freq_q;
    read_nco_q  <= read_nco;
  end

  for (genvar e = 0; e < NumEntry; e++) begin : g_nco
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        nco_q[e] <= '0;
      end else if (write_sel_q[e]) begin
        nco_q[e] <= read_nco_q + read_freq_q;
      end
    end
  end

  assign epoch_valid_o = tag_q[NcoLat].valid && tag_q[NcoLat].epoch;
  assign epoch_chan_o  = tag_q[NcoLat].chan;
  assign epoch_tone_o  = ToneW'(FirstTone) + ToneW'(tag_q[NcoLat].slot);
  assign epoch_nco_o   = read_nco_q;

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
      .phase_i(read_nco_q[TonePhaseW-1-:SinCosPhaseW]),
      .sin_o  (sin_val),
      .cos_o  (cos_val)
  );

  // Each multiplier takes the sample from its own register, so that synthesis
  // keeps their input registers apart.
  logic signed [PmW-1:0] value_cos_q;
  logic signed [PmW-1:0] value_sin_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_cos_q <= '0;
    end else begin
      value_cos_q <= tag_q[TagLat-1].value;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_sin_q <= '0;
    end else begin
      value_sin_q <= tag_q[TagLat-1].value;
    end
  end

  tg_mul #(
      .AW    (PmW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_cos (
      .clk_i(clk_i),
      .a_i  (value_cos_q),
      .b_i  (cos_val),
      .p_o  (prod_cos)
  );

  tg_mul #(
      .AW    (PmW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_sin (
      .clk_i(clk_i),
      .a_i  (value_sin_q),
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
  logic signed [ProdW-1:0] round_neg_sin;
  logic signed [TermW-1:0] term_re_q;
  logic signed [TermW-1:0] term_im_q;
  tag_t                    term_tag_q;
  logic                    unused_round;
  logic                    unused_term_value;

  // The negated term is rounded from the complemented product, which equals
  // the negation of the rounded product and needs one adder.
  assign round_cos     = (prod_cos + ProdW'(1 << (TermShift - 1))) >>> TermShift;
  assign round_neg_sin = (~prod_sin + ProdW'(1 << (TermShift - 1))) >>> TermShift;
  assign unused_round  = ^{round_cos[ProdW-1:TermW], round_neg_sin[ProdW-1:TermW]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_tag_q <= '0;
    end else begin
      term_tag_q <= mix_tag_q[MulLat];
    end
  end

  always_ff @(posedge clk_i) begin
    term_re_q <= round_cos[TermW-1:0];
    term_im_q <= round_neg_sin[TermW-1:0];
  end

  // ===========================================================================
  // Epoch accumulation
  // ===========================================================================

  // The accumulator is read in one cycle and written back in the next, each
  // through registered one-hot selects with a copy for either part. The same
  // sum comes round again only with the channel's next sample, 16 cycles
  // later.
  logic        [ NumChan-1:0][LaneTones-1:0][AccW-1:0] acc_re_q;
  logic        [ NumChan-1:0][LaneTones-1:0][AccW-1:0] acc_im_q;
  logic        [NumEntry-1:0]                          acc_read_re_q;
  logic        [NumEntry-1:0]                          acc_read_im_q;
  logic        [NumEntry-1:0]                          acc_write_re_q;
  logic        [NumEntry-1:0]                          acc_write_im_q;
  tag_t                                                read_tag_q;
  logic signed [   TermW-1:0]                          read_term_re_q;
  logic signed [   TermW-1:0]                          read_term_im_q;
  logic        [    AccW-1:0]                          read_acc_re;
  logic        [    AccW-1:0]                          read_acc_im;
  logic        [    AccW-1:0]                          read_acc_re_q;
  logic        [    AccW-1:0]                          read_acc_im_q;
  logic        [    AccW-1:0]                          sum_re;
  logic        [    AccW-1:0]                          sum_im;

  assign unused_term_value = ^{term_tag_q.value, read_tag_q.value};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q <= '0;
    end else begin
      read_tag_q <= term_tag_q;
    end
  end

  tg_rng_select #(
      .NumSlot(LaneTones),
      .SlotW  (SlotW)
  ) u_acc_read_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .chan_i (mix_tag_q[MulLat].chan),
      .slot_i (mix_tag_q[MulLat].slot),
      .hot_o  (acc_read_re_q)
  );

  tg_rng_select #(
      .NumSlot(LaneTones),
      .SlotW  (SlotW)
  ) u_acc_read_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .chan_i (mix_tag_q[MulLat].chan),
      .slot_i (mix_tag_q[MulLat].slot),
      .hot_o  (acc_read_im_q)
  );

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_write_re_q <= '0;
    end else begin
      acc_write_re_q <= acc_read_re_q & {NumEntry{term_tag_q.valid}};
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_write_im_q <= '0;
    end else begin
      acc_write_im_q <= acc_read_im_q & {NumEntry{term_tag_q.valid}};
    end
  end

  pick_set_t acc_re_set;
  pick_set_t acc_im_set;

  always_comb begin
    acc_re_set = '0;
    acc_im_set = '0;
    for (int c = 0; c < NumChan; c++) begin
      for (int s = 0; s < LaneTones; s++) begin
        acc_re_set[c*LaneTones+s] = MathW'(acc_re_q[c][s]);
        acc_im_set[c*LaneTones+s] = MathW'(acc_im_q[c][s]);
      end
    end
  end

  assign read_acc_re = AccW'(pick_hot(PickMax'(acc_read_re_q), acc_re_set));
  assign read_acc_im = AccW'(pick_hot(PickMax'(acc_read_im_q), acc_im_set));

  always_ff @(posedge clk_i) begin
    read_term_re_q <= term_re_q;
    read_term_im_q <= term_im_q;
    read_acc_re_q  <= read_acc_re;
    read_acc_im_q  <= read_acc_im;
  end

  // the flagged sample starts the next sum
  assign sum_re = read_tag_q.epoch ? AccW'(read_term_re_q) : read_acc_re_q + AccW'(read_term_re_q);
  assign sum_im = read_tag_q.epoch ? AccW'(read_term_im_q) : read_acc_im_q + AccW'(read_term_im_q);

  for (genvar c = 0; c < NumChan; c++) begin : g_acc_chan
    for (genvar s = 0; s < LaneTones; s++) begin : g_acc_tone
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          acc_re_q[c][s] <= '0;
        end else if (acc_write_re_q[c*LaneTones+s]) begin
          acc_re_q[c][s] <= sum_re;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          acc_im_q[c][s] <= '0;
        end else if (acc_write_im_q[c*LaneTones+s]) begin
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
  `TG_ASSERT_IMPL(a_sample_spacing, pm_hold_q, !busy_q)
  `TG_ASSERT(a_one_write, $onehot0(write_sel_q))
  `TG_ASSERT(a_acc_copies, acc_write_re_q == acc_write_im_q)
  `TG_ASSERT(a_value_copies, value_cos_q == tag_q[TagLat].value && value_sin_q == value_cos_q)

endmodule
