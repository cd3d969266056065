// -----------------------------------------------------------------------------
// tg_rng_polar.sv : closed tone sums to angle and amplitude, one at a time
// -----------------------------------------------------------------------------

module tg_rng_polar
  import tg_pkg::*;
  import tg_math_pkg::*;
#(
    parameter int unsigned AccW  = 41,
    parameter int unsigned LenW  = 24,
    parameter int unsigned NumIn = 2,
    parameter int unsigned OpGap = 20
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumIn-1:0]            close_valid_i,
    input logic [NumIn-1:0][ChanW-1:0] close_chan_i,
    input logic [NumIn-1:0][ToneW-1:0] close_tone_i,
    input logic [NumIn-1:0][ AccW-1:0] close_re_i,
    input logic [NumIn-1:0][ AccW-1:0] close_im_i,
    input logic                        ready_i,
    input logic [ChanW-1:0]            ready_chan_i,

    input logic [NumChan-1:0][LenW-1:0] len_i,

    output logic                  angle_valid_o,
    output logic [     ChanW-1:0] angle_chan_o,
    output logic [     ToneW-1:0] angle_tone_o,
    output logic [TonePhaseW-1:0] angle_o,

    output logic             valid_o,
    output logic [ChanW-1:0] chan_o,
    output logic [ToneW-1:0] tone_o,
    output logic [     15:0] amp_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned AmpW = 16;
  localparam int unsigned NumW = AccW + 2;
  localparam int unsigned CordicW = 32;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned GapW = $clog2(OpGap);
  localparam int unsigned QueueDepth = NumChan;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  // ===========================================================================
  // Closed sums
  // ===========================================================================

  // The flagged sample opens the next sum at once, so every closed sum is
  // copied here and waits for its turn.
  logic [NumChan-1:0][NumTone-1:0][AccW-1:0] closed_re_q;
  logic [NumChan-1:0][NumTone-1:0][AccW-1:0] closed_im_q;

  for (genvar c = 0; c < NumChan; c++) begin : g_closed_chan
    for (genvar k = 0; k < NumTone; k++) begin : g_closed_tone
      logic [NumIn-1:0] hit;
      logic [ AccW-1:0] re;
      logic [ AccW-1:0] im;

      always_comb begin
        re = close_re_i[0];
        im = close_im_i[0];
        for (int l = 0; l < NumIn; l++) begin
          hit[l] = close_valid_i[l] && close_chan_i[l] == ChanW'(c) && close_tone_i[l] == ToneW'(k);
          if (hit[l]) begin
            re = close_re_i[l];
            im = close_im_i[l];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (|hit) begin
          closed_re_q[c][k] <= re;
          closed_im_q[c][k] <= im;
        end
      end
    end
  end

  // ===========================================================================
  // Channel queue
  // ===========================================================================

  logic [ QueueDepth-1:0][ChanW-1:0] queue_q;
  logic [  QueuePtrW-1:0]            queue_wr_q;
  logic [  QueuePtrW-1:0]            queue_rd_q;
  logic [QueueCountW-1:0]            queue_count_q;
  logic                              queue_pop;

  for (genvar e = 0; e < QueueDepth; e++) begin : g_queue
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        queue_q[e] <= '0;
      end else if (ready_i && queue_wr_q == QueuePtrW'(e)) begin
        queue_q[e] <= ready_chan_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else begin
      if (ready_i) begin
        queue_wr_q <= queue_wr_q + QueuePtrW'(1);
      end
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + QueuePtrW'(1);
      end
      if (ready_i && !queue_pop) begin
        queue_count_q <= queue_count_q + QueueCountW'(1);
      end else if (queue_pop && !ready_i) begin
        queue_count_q <= queue_count_q - QueueCountW'(1);
      end
    end
  end

  // ===========================================================================
  // Issue, one sum every OpGap cycles
  // ===========================================================================

  logic             work_q;
  logic [ChanW-1:0] work_chan_q;
  logic [ToneW-1:0] work_tone_q;
  logic [ GapW-1:0] gap_q;
  logic             issue;

  assign issue = work_q && (gap_q == '0);
  assign queue_pop = (!work_q || (issue && work_tone_q == ToneW'(NumTone - 1)))
                   && (queue_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q      <= 1'b0;
      work_chan_q <= '0;
      work_tone_q <= '0;
      gap_q       <= '0;
    end else begin
      if (issue) begin
        gap_q <= GapW'(OpGap - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - GapW'(1);
      end
      if (queue_pop) begin
        work_q      <= 1'b1;
        work_chan_q <= queue_q[queue_rd_q];
        work_tone_q <= '0;
      end else if (issue) begin
        work_q      <= (work_tone_q != ToneW'(NumTone - 1));
        work_tone_q <= work_tone_q + ToneW'(1);
      end
    end
  end

  // ===========================================================================
  // Operand select and block normalization
  // ===========================================================================

  // The sum is picked a cycle after its issue through registered one-hot
  // selects, a copy for either part. The CORDIC takes at most 32-bit
  // operands, so both sums are shifted right by a common amount and the
  // magnitude is shifted back afterwards.
  localparam int unsigned NumSum = NumChan * NumTone;

  logic                      pick_valid_q;
  logic        [  ChanW-1:0] pick_chan_q;
  logic        [  ToneW-1:0] pick_tone_q;
  logic        [ NumSum-1:0] pick_re_q;
  logic        [ NumSum-1:0] pick_im_q;
  logic        [   AccW-1:0] pick_re;
  logic        [   AccW-1:0] pick_im;
  logic                      sel_valid_q;
  logic        [  ChanW-1:0] sel_chan_q;
  logic        [  ToneW-1:0] sel_tone_q;
  logic signed [   AccW-1:0] sel_re_q;
  logic signed [   AccW-1:0] sel_im_q;
  logic        [   AccW-1:0] bound;
  logic        [ ShiftW-1:0] shift;
  logic                      norm_valid_q;
  logic        [  ChanW-1:0] norm_chan_q;
  logic        [  ToneW-1:0] norm_tone_q;
  logic        [ ShiftW-1:0] norm_shift_q;
  logic signed [   AccW-1:0] norm_re_q;
  logic signed [   AccW-1:0] norm_im_q;
  logic signed [   AccW-1:0] shifted_re;
  logic signed [   AccW-1:0] shifted_im;
  logic                      unused_shifted;
  logic                      start_q;
  logic signed [CordicW-1:0] start_re_q;
  logic signed [CordicW-1:0] start_im_q;
  logic        [  ChanW-1:0] start_chan_q;
  logic        [  ToneW-1:0] start_tone_q;
  logic        [ ShiftW-1:0] start_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      sel_valid_q  <= 1'b0;
      norm_valid_q <= 1'b0;
      start_q      <= 1'b0;
    end else begin
      pick_valid_q <= issue;
      sel_valid_q  <= pick_valid_q;
      norm_valid_q <= sel_valid_q;
      start_q      <= norm_valid_q;
    end
  end

  tg_rng_select u_pick_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .chan_i (work_chan_q),
      .slot_i (work_tone_q),
      .hot_o  (pick_re_q)
  );

  tg_rng_select u_pick_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .chan_i (work_chan_q),
      .slot_i (work_tone_q),
      .hot_o  (pick_im_q)
  );

  pick_set_t closed_re_set;
  pick_set_t closed_im_set;

  always_comb begin
    closed_re_set = '0;
    closed_im_set = '0;
    for (int c = 0; c < NumChan; c++) begin
      for (int k = 0; k < NumTone; k++) begin
        closed_re_set[c*NumTone+k] = MathW'(closed_re_q[c][k]);
        closed_im_set[c*NumTone+k] = MathW'(closed_im_q[c][k]);
      end
    end
  end

  assign pick_re = AccW'(pick_hot(PickMax'(pick_re_q), closed_re_set));
  assign pick_im = AccW'(pick_hot(PickMax'(pick_im_q), closed_im_set));

  always_ff @(posedge clk_i) begin
    pick_chan_q <= work_chan_q;
    pick_tone_q <= work_tone_q;
    sel_chan_q  <= pick_chan_q;
    sel_tone_q  <= pick_tone_q;
    sel_re_q    <= pick_re;
    sel_im_q    <= pick_im;
  end

  assign bound = (sel_re_q ^ {AccW{sel_re_q[AccW-1]}}) | (sel_im_q ^ {AccW{sel_im_q[AccW-1]}});

  always_comb begin
    shift = '0;
    for (int b = CordicW - 1; b < AccW - 1; b++) begin
      if (bound[b]) begin
        shift = ShiftW'(b - CordicW + 2);
      end
    end
  end

  assign shifted_re     = norm_re_q >>> norm_shift_q;
  assign shifted_im     = norm_im_q >>> norm_shift_q;
  assign unused_shifted = ^{shifted_re[AccW-1:CordicW], shifted_im[AccW-1:CordicW]};

  always_ff @(posedge clk_i) begin
    norm_chan_q   <= sel_chan_q;
    norm_tone_q   <= sel_tone_q;
    norm_shift_q  <= shift;
    norm_re_q     <= sel_re_q;
    norm_im_q     <= sel_im_q;
    start_chan_q  <= norm_chan_q;
    start_tone_q  <= norm_tone_q;
    start_shift_q <= norm_shift_q;
    start_re_q    <= shifted_re[CordicW-1:0];
    start_im_q    <= shifted_im[CordicW-1:0];
  end

  // ===========================================================================
  // Angle and magnitude
  // ===========================================================================

  logic                  cordic_busy;
  logic                  cordic_done;
  logic [     CordicW:0] cordic_mag;
  logic [TonePhaseW-1:0] cordic_angle;
  logic [     ChanW-1:0] cordic_chan_q;
  logic [     ToneW-1:0] cordic_tone_q;
  logic [    ShiftW-1:0] cordic_shift_q;
  logic [        AccW:0] out_mag;
  logic                  unused_cordic_busy;

  tg_rng_cordic #(
      .InW(CordicW)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_q),
      .x_i    (start_re_q),
      .y_i    (start_im_q),
      .busy_o (cordic_busy),
      .done_o (cordic_done),
      .mag_o  (cordic_mag),
      .angle_o(cordic_angle)
  );

  assign unused_cordic_busy = cordic_busy;

  always_ff @(posedge clk_i) begin
    if (start_q) begin
      cordic_chan_q  <= start_chan_q;
      cordic_tone_q  <= start_tone_q;
      cordic_shift_q <= start_shift_q;
    end
  end

  assign out_mag       = (AccW + 1)'(cordic_mag) << cordic_shift_q;

  assign angle_valid_o = cordic_done;
  assign angle_chan_o  = cordic_chan_q;
  assign angle_tone_o  = cordic_tone_q;
  assign angle_o       = cordic_angle;

  // ===========================================================================
  // Amplitude
  // ===========================================================================

  logic             div_busy;
  logic             div_done;
  logic [ChanW-1:0] div_chan_q;
  logic [ToneW-1:0] div_tone_q;
  logic             unused_div_busy;
  logic [ LenW-1:0] den_q;

  tg_rng_div #(
      .NumW (NumW),
      .DenW (LenW),
      .QuotW(AmpW)
  ) u_div (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(cordic_done),
      .num_i  ({out_mag, 1'b0}),
      .den_i  (den_q),
      .busy_o (div_busy),
      .done_o (div_done),
      .quot_o (amp_o)
  );

  assign unused_div_busy = div_busy;

  // the channel of a CORDIC result is known from its start
  always_ff @(posedge clk_i) begin
    den_q <= len_i[cordic_chan_q];
  end

  always_ff @(posedge clk_i) begin
    if (cordic_done) begin
      div_chan_q <= cordic_chan_q;
      div_tone_q <= cordic_tone_q;
    end
  end

  assign valid_o = div_done;
  assign chan_o  = div_chan_q;
  assign tone_o  = div_tone_q;

  `TG_ASSERT_INIT(a_gap_covers_cordic, OpGap >= 20)
  `TG_ASSERT_IMPL(a_queue_room, ready_i, queue_count_q != QueueCountW'(QueueDepth))
  `TG_ASSERT_IMPL(a_one_close_per_sum, close_valid_i[0] && close_valid_i[NumIn-1],
                  close_tone_i[0] != close_tone_i[NumIn-1])
  `TG_ASSERT_IMPL(a_cordic_free, start_q, !cordic_busy || cordic_done)
  `TG_ASSERT_IMPL(a_div_free, cordic_done, !div_busy || div_done)
  `TG_ASSERT_KNOWN(a_valid_known, valid_o)
  `TG_ASSERT(a_pick_copies, pick_re_q == pick_im_q)
  `TG_ASSERT(a_pick_one, $onehot0(pick_re_q))

endmodule
