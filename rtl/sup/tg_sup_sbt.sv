// -----------------------------------------------------------------------------
// tg_sup_sbt.sv : sideband test position correlators and powers
// -----------------------------------------------------------------------------

module tg_sup_sbt
  import tg_pkg::*;
  import tg_sup_fit_pkg::*;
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

  localparam int unsigned NumPos = 4 * NumTone + 9;
  localparam int unsigned PosW = 5;
  localparam int unsigned NumSlot = 2 * NumTone + 5;
  localparam int unsigned RingLen = 16;
  localparam int unsigned AccW = 48;
  localparam int unsigned AmpW = 24;
  localparam int unsigned PowW = 48;
  localparam int unsigned TestLen = 145_833;
  localparam int unsigned CountW = 18;
  localparam int unsigned LineShift = 2;
  localparam int unsigned AmpShift = 22;
  localparam int unsigned LineLat = SinCosLat + 3;

  // floor positions at +-750 and +-850 kHz
  localparam logic [TonePhaseW-1:0] FloorWordA = 32'd552_210_083;
  localparam logic [TonePhaseW-1:0] FloorWordB = 32'd625_838_094;

  // slots of the sample frame
  localparam int unsigned SlotDouble = NumTone;
  localparam int unsigned SlotSum = 2 * NumTone;
  localparam int unsigned SlotDiff = 2 * NumTone + 1;
  localparam int unsigned SlotFloorA = 2 * NumTone + 2;
  localparam int unsigned SlotFloorB = 2 * NumTone + 3;
  localparam int unsigned SlotCarrier = 2 * NumTone + 4;

  typedef enum logic [1:0] {
    SbtIdle = 2'd0,
    SbtRun  = 2'd1,
    SbtDump = 2'd2,
    SbtFit  = 2'd3
  } sbt_state_e;

  // ===========================================================================
  // Channel selection
  // ===========================================================================

  sbt_state_e                state_q;
  logic        [  ChanW-1:0] chan_q;
  logic        [  ChanW-1:0] next_q;
  sbt_tone_t                 tone_q;
  logic        [   GenW-1:0] gen_q;
  logic        [ CountW-1:0] count_q;
  logic                      abort;
  logic                      fit_start_q;
  logic                      fit_done;
  logic                      fit_busy_q;
  logic                      drained;
  logic                      read_done;
  logic        [        7:0] fit_code;
  logic                      fit_false;
  logic signed [  FreqW-1:0] fit_step;
  logic                      take;

  // A test belongs to the setting generation it started in, and a new
  // generation of its channel discards it.
  logic        [NumChan-1:0] gen_moved;

  for (genvar c = 0; c < NumChan; c++) begin : g_moved
    assign gen_moved[c] = cfg_i[c].gen != gen_q;
  end

  assign abort = state_q != SbtIdle && (!eligible_i[chan_q] || gen_moved[chan_q]);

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
      count_q    <= '0;
      fit_code_o <= '0;
      fit_step_o <= '0;
    end else begin
      unique case (state_q)
        SbtIdle: begin
          count_q <= '0;
          if (drained) begin
            next_q <= next_q + 1'b1;
            if (wanted[next_q]) begin
              state_q <= SbtRun;
              chan_q  <= next_q;
            end
          end
        end
        SbtRun: begin
          if (abort) begin
            state_q <= SbtIdle;
          end else if (take) begin
            count_q <= count_q + 1'b1;
            if (count_q == CountW'(TestLen - 1)) begin
              state_q <= SbtDump;
            end
          end
        end
        SbtDump: begin
          if (abort) begin
            state_q <= SbtIdle;
          end else if (read_done) begin
            state_q <= SbtFit;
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

  // Held setting
  // The tone set is captured through one-hot copies of the channel pointer,
  // one per tone, because the binary pointer as a select would load every
  // bit of four tone sets.
  logic                                 start;
  logic      [NumTone-1:0][NumChan-1:0] pick_q;
  logic      [NumChan-1:0]              gen_pick_q;
  sbt_tone_t                            tone_pick;
  logic      [   GenW-1:0]              gen_pick;

  assign start = state_q == SbtIdle && drained && wanted[next_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q     <= {NumTone{NumChan'(1)}};
      gen_pick_q <= NumChan'(1);
    end else if (state_q == SbtIdle && drained) begin
      for (int k = 0; k < NumTone; k++) begin
        pick_q[k] <= {pick_q[k][NumChan-2:0], pick_q[k][NumChan-1]};
      end
      gen_pick_q <= {gen_pick_q[NumChan-2:0], gen_pick_q[NumChan-1]};
    end
  end

  always_comb begin
    tone_pick = '0;
    gen_pick  = '0;
    for (int c = 0; c < NumChan; c++) begin
      for (int k = 0; k < NumTone; k++) begin
        tone_pick.enable[k] |= pick_q[k][c] & cfg_i[c].tone.enable[k];
        tone_pick.freq[k] |= pick_q[k][c] ? cfg_i[c].tone.freq[k] : '0;
        tone_pick.index[k] |= pick_q[k][c] ? cfg_i[c].tone.index[k] : '0;
      end
      gen_pick |= gen_pick_q[c] ? cfg_i[c].gen : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tone_q <= '0;
      gen_q  <= '0;
    end else if (start) begin
      tone_q <= tone_pick;
      gen_q  <= gen_pick;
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
  // Slot sequence
  // ===========================================================================

  // Each sample of the channel is turned to every position in one slot per
  // cycle. A slot serves the upper and lower position of one mixer phase, so
  // fifteen slots fit the sixteen cycles between samples of a channel.
  logic        [NumSlot-1:0] slot_q;
  logic                      slot_busy;
  logic signed [    CsW-1:0] re_q;
  logic signed [    CsW-1:0] im_q;

  assign take = cs_i.valid && cs_i.chan == chan_q && state_q == SbtRun && !abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (take) begin
      slot_q <= NumSlot'(1);
    end else begin
      slot_q <= slot_q << 1;
    end
  end

  assign slot_busy = slot_q != '0;

  always_ff @(posedge clk_i) begin
    if (take) begin
      re_q <= cs_i.re;
      im_q <= cs_i.im;
    end
  end

  // ===========================================================================
  // Mixer phases
  // ===========================================================================

  // the cross slots run on any pair, and the fit leaves them out when there
  // is none
  sbt_pair_t pair;

  tg_sup_pair u_pair (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(tone_q.enable),
      .index_i (tone_q.index),
      .valid_o (pair.valid),
      .first_o (pair.first),
      .second_o(pair.second)
  );

  // tone phases step in the slot of their doubled phase, the floor phases in
  // their own slot
  logic [   NumTone-1:0][TonePhaseW-1:0] phase_q;
  logic [           1:0][TonePhaseW-1:0] floor_phase_q;
  logic [   NumTone-1:0]                 step_tone;
  logic [TonePhaseW-1:0]                 step_phase;
  logic [TonePhaseW-1:0]                 step_freq;
  logic [TonePhaseW-1:0]                 step_sum;

  assign step_tone = slot_q[SlotDouble+:NumTone];

  always_comb begin
    step_phase = '0;
    step_freq  = '0;
    for (int k = 0; k < NumTone; k++) begin
      step_phase |= step_tone[k] ? phase_q[k] : '0;
      step_freq |= step_tone[k] ? tone_q.freq[k] : '0;
    end
  end

  assign step_sum = step_phase + step_freq;

  for (genvar k = 0; k < NumTone; k++) begin : g_phase
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[k] <= '0;
      end else if (state_q == SbtIdle) begin
        phase_q[k] <= '0;
      end else if (step_tone[k]) begin
        phase_q[k] <= step_sum;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_phase_q <= '0;
    end else if (state_q == SbtIdle) begin
      floor_phase_q <= '0;
    end else begin
      if (slot_q[SlotFloorA]) begin
        floor_phase_q[0] <= floor_phase_q[0] + FloorWordA;
      end
      if (slot_q[SlotFloorB]) begin
        floor_phase_q[1] <= floor_phase_q[1] + FloorWordB;
      end
    end
  end

  // the pair of largest index, as the sum and the difference of its phases
  logic [TonePhaseW-1:0] first_phase;
  logic [TonePhaseW-1:0] second_phase;
  logic [TonePhaseW-1:0] mix_phase;

  assign first_phase  = phase_q[pair.first];
  assign second_phase = phase_q[pair.second];

  always_comb begin
    mix_phase = '0;
    for (int k = 0; k < NumTone; k++) begin
      mix_phase |= slot_q[k] ? phase_q[k] : '0;
      mix_phase |= slot_q[SlotDouble+k] ? phase_q[k] << 1 : '0;
    end
    mix_phase |= slot_q[SlotSum] ? first_phase + second_phase : '0;
    mix_phase |= slot_q[SlotDiff] ? first_phase - second_phase : '0;
    mix_phase |= slot_q[SlotFloorA] ? floor_phase_q[0] : '0;
    mix_phase |= slot_q[SlotFloorB] ? floor_phase_q[1] : '0;
  end

  logic signed [SinCosW-1:0] sin_w;
  logic signed [SinCosW-1:0] cos_w;

  tg_sincos u_sincos (
      .clk_i  (clk_i),
      .phase_i(mix_phase[TonePhaseW-1-:SinCosPhaseW]),
      .sin_o  (sin_w),
      .cos_o  (cos_w)
  );

  // sample and valid alongside the sine pipeline
  logic [SinCosLat-1:0]          sc_valid_q;
  logic [SinCosLat-1:0][CsW-1:0] sc_re_q;
  logic [SinCosLat-1:0][CsW-1:0] sc_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_valid_q <= '0;
    end else begin
      sc_valid_q <= {sc_valid_q[SinCosLat-2:0], slot_busy};
    end
  end

  always_ff @(posedge clk_i) begin
    sc_re_q <= {sc_re_q[SinCosLat-2:0], re_q};
    sc_im_q <= {sc_im_q[SinCosLat-2:0], im_q};
  end

  // ===========================================================================
  // Mixers
  // ===========================================================================

  // I cos, Q sin, Q cos, I sin
  logic signed [    3:0][CsW+SinCosW-1:0] prod;
  logic signed [    3:0][        CsW-1:0] pa;
  logic signed [    3:0][    SinCosW-1:0] pb;
  logic signed [CsW-1:0]                  mix_re;
  logic signed [CsW-1:0]                  mix_im;

  assign mix_re = sc_re_q[SinCosLat-1];
  assign mix_im = sc_im_q[SinCosLat-1];
  assign pa     = {mix_re, mix_im, mix_im, mix_re};
  assign pb     = {cos_w, sin_w, cos_w, sin_w};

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

  logic [1:0] mv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mv_q <= '0;
    end else begin
      mv_q <= {mv_q[0], sc_valid_q[SinCosLat-1]};
    end
  end

  // upper and lower position of the slot, (I + jQ) e^(-+j phase)
  localparam int unsigned LineW = CsW + SinCosW + 1;

  logic                    line_add_q;
  logic signed [LineW-1:0] upper_re_q;
  logic signed [LineW-1:0] upper_im_q;
  logic signed [LineW-1:0] lower_re_q;
  logic signed [LineW-1:0] lower_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_add_q <= 1'b0;
    end else begin
      line_add_q <= mv_q[1] && state_q != SbtIdle;
    end
  end

  always_ff @(posedge clk_i) begin
    upper_re_q <= LineW'($signed(prod[3])) + LineW'($signed(prod[2]));
    upper_im_q <= LineW'($signed(prod[1])) - LineW'($signed(prod[0]));
    lower_re_q <= LineW'($signed(prod[3])) - LineW'($signed(prod[2]));
    lower_im_q <= LineW'($signed(prod[1])) + LineW'($signed(prod[0]));
  end

  // ===========================================================================
  // Rotating accumulator bank
  // ===========================================================================

  // The bank turns by one entry in every cycle, and the slot whose products
  // arrive is always at its head, because samples of the channel come every
  // sixteen cycles. The head's id is counted to find slot 0 for the read-out.
  typedef struct packed {
    logic signed [AccW-1:0] upper_re;
    logic signed [AccW-1:0] upper_im;
    logic signed [AccW-1:0] lower_re;
    logic signed [AccW-1:0] lower_im;
  } acc_entry_t;

  acc_entry_t [RingLen-1:0] ring_q;
  acc_entry_t               head_sum;
  logic       [        3:0] rot_q;
  logic       [        3:0] base_q;
  logic                     first_q;

  assign head_sum.upper_re = ring_q[0].upper_re + AccW'(upper_re_q >>> LineShift);
  assign head_sum.upper_im = ring_q[0].upper_im + AccW'(upper_im_q >>> LineShift);
  assign head_sum.lower_re = ring_q[0].lower_re + AccW'(lower_re_q >>> LineShift);
  assign head_sum.lower_im = ring_q[0].lower_im + AccW'(lower_im_q >>> LineShift);

  always_ff @(posedge clk_i) begin
    if (state_q == SbtIdle) begin
      ring_q <= '0;
    end else begin
      for (int e = 0; e < RingLen - 1; e++) begin
        ring_q[e] <= ring_q[e+1];
      end
      ring_q[RingLen-1] <= line_add_q ? head_sum : ring_q[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_q   <= '0;
      base_q  <= '0;
      first_q <= 1'b0;
    end else begin
      rot_q <= rot_q + 1'b1;
      if (state_q == SbtIdle) begin
        first_q <= 1'b1;
      end else if (take && first_q) begin
        first_q <= 1'b0;
        base_q  <= rot_q + 4'(LineLat + 1);
      end
    end
  end

  // ===========================================================================
  // Read-out
  // ===========================================================================

  // Once the last products are in, the bank is read from slot 0 over two
  // turns, the upper positions in the first and the lower in the second.
  logic       read_busy_q;
  logic [4:0] read_q;
  logic       read_slot_ok;
  logic       flushed;

  assign flushed = !slot_busy && sc_valid_q == '0 && mv_q == '0 && !line_add_q;
  assign read_slot_ok = read_q[3:0] < 4'(SlotCarrier) ||
                        (read_q[3:0] == 4'(SlotCarrier) && !read_q[4]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= 1'b0;
      read_q      <= '0;
    end else if (state_q != SbtDump || abort) begin
      read_busy_q <= 1'b0;
      read_q      <= '0;
    end else if (read_busy_q) begin
      read_q      <= read_q + 1'b1;
      read_busy_q <= read_q != 5'd31;
    end else if (read_q == '0 && flushed && rot_q + 1'b1 == base_q) begin
      read_busy_q <= 1'b1;
    end
  end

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

  // position of the value read, 0 for the carrier
  logic [PosW-1:0] read_pos;

  assign read_pos = read_q[3:0] == 4'(SlotCarrier) ? '0 : PosW'({read_q[3:0], read_q[4]}) + 1'b1;

  logic signed [AmpW-1:0]           sq_re_q;
  logic signed [AmpW-1:0]           sq_im_q;
  logic        [     4:0]           pv_q;
  logic        [     4:0][PosW-1:0] pi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pv_q <= '0;
      pi_q <= '0;
    end else begin
      pv_q <= {pv_q[3:0], read_busy_q && read_slot_ok && state_q == SbtDump && !abort};
      pi_q <= {pi_q[3:0], read_pos};
    end
  end

  always_ff @(posedge clk_i) begin
    sq_re_q <= amp(read_q[4] ? ring_q[0].lower_re : ring_q[0].upper_re);
    sq_im_q <= amp(read_q[4] ? ring_q[0].lower_im : ring_q[0].upper_im);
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
  logic [PowW-1:0] pos_pow_q;

  always_ff @(posedge clk_i) begin
    square_re_q <= {re_hh, re_ll[2*SqHalfW-1:0]} + (PowW'(re_hl) << (SqHalfW + 1));
    square_im_q <= {im_hh, im_ll[2*SqHalfW-1:0]} + (PowW'(im_hl) << (SqHalfW + 1));
    pos_pow_q   <= square_re_q + square_im_q;
  end

  logic [NumPos-1:0][PowW-1:0] pow_q;

  for (genvar p = 0; p < NumPos; p++) begin : g_pow
    always_ff @(posedge clk_i) begin
      if (pv_q[4] && pi_q[4] == PosW'(p)) begin
        pow_q[p] <= pos_pow_q;
      end
    end
  end

  // the last power, of -g1, is written from the last read cycle on
  assign read_done = pv_q[4] && pi_q[4] == PosW'(NumPos - 1);

  // ===========================================================================
  // Pattern fit
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_start_q <= 1'b0;
    end else begin
      fit_start_q <= state_q == SbtDump && read_done && !abort;
    end
  end

  // A fit runs to its end once started, so the busy flag outlives an
  // abandoned test and holds the next one off until the fit is done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_busy_q <= 1'b0;
    end else if (fit_done) begin
      fit_busy_q <= 1'b0;
    end else if (fit_start_q) begin
      fit_busy_q <= 1'b1;
    end
  end

  // The position setup runs on the held tone set during the window, from the
  // cycle after the pair is registered.
  logic [1:0] setup_start_q;
  logic       setup_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_start_q <= '0;
    end else begin
      setup_start_q <= {setup_start_q[0], start};
    end
  end

  tg_sup_fit #(
      .NumPos(NumPos),
      .PowW  (PowW)
  ) u_fit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .setup_i     (setup_start_q[1]),
      .start_i     (fit_start_q),
      .tone_i      (tone_q),
      .pair_i      (pair),
      .pow_i       (pow_q),
      .setup_busy_o(setup_busy),
      .done_o      (fit_done),
      .false_o     (fit_false),
      .code_o      (fit_code),
      .step_o      (fit_step)
  );

  // ===========================================================================
  // Drain
  // ===========================================================================

  // An abandoned test leaves its slots, read-out and fit running. The next
  // test starts once all of them are done, because a sample taken earlier
  // would land in the cleared bank beside the late products of the last one.
  logic work_drained;

  assign work_drained = flushed && !read_busy_q && pv_q == '0 && !fit_start_q && !fit_busy_q;
  assign drained = work_drained && setup_start_q == '0 && !setup_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_no_sample_while_busy, !(take && slot_busy))
  `TG_ASSERT_ONEHOT0(a_slot_onehot, slot_q)
`ifndef FORMAL
  // The base is set a whole test window before, out of reach of the
  // induction depth of the proof, so this one is left to simulation.
  `TG_ASSERT(a_bank_aligned, !(take && !first_q) || rot_q + 4'(LineLat + 1) == base_q)
`endif
  `TG_ASSERT_ONEHOT0(a_one_verdict, false_lock_o)
  `TG_ASSERT(a_pick_follows, gen_pick_q == NumChan'(1) << next_q)
  `TG_ASSERT(a_tone_pick_follows, pick_q == {NumTone{gen_pick_q}})
  `TG_ASSERT(a_fit_held_off, !(fit_busy_q && state_q == SbtRun))
`ifndef FORMAL
  // the setup ends long before the window does
  `TG_ASSERT(a_setup_before_fit, !(fit_start_q && setup_busy))
`endif
  `TG_ASSERT_INIT(a_slots_fit_frame, NumSlot < RingLen)

  // discards in each part of the drain
  `TG_COVER(c_discard_tone_step, abort && step_tone != '0)
  `TG_COVER(c_discard_power_write, abort && pv_q != '0)
  `TG_COVER(c_discard_fit, abort && (fit_start_q || fit_busy_q))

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

  // the setup of the test itself runs from its start
  `TG_ASSERT(a_fresh_test_drained, !(fresh_q && state_q != SbtIdle) || work_drained)
`endif

endmodule
