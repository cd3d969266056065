// -----------------------------------------------------------------------------
// tg_demod_sync_loop.sv : Gardner detector, timing lock and loop filter
// -----------------------------------------------------------------------------

module tg_demod_sync_loop
  import tg_pkg::*;
  import tg_demod_pkg::*;
  import tg_math_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sym_iq_t                             sym_i,
    input logic    [        1:0][ NumChan-1:0] sel_i,
    input logic    [NumChan-1:0]               run_i,
    input logic    [NumChan-1:0][SymRateW-1:0] word_i,
    input logic    [NumChan-1:0][   LeadW-1:0] lead_i,
    input logic    [NumChan-1:0][   MantW-1:0] mant_i,

    output logic [NumChan-1:0][SymPhaseW-1:0] inc_o,
    output logic [NumChan-1:0]                lock_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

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
  localparam int unsigned PropShiftLock = 7;
  localparam int unsigned PropShiftTrack = 9;
  localparam int unsigned IntShiftAcq = 10;
  localparam int unsigned IntShiftLock = 14;
  localparam int unsigned IntShiftTrack = 18;
  localparam int unsigned NarrowLog2 = 9;
  localparam int unsigned IntLimitShift = 7;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [PowLeadW-1:0] pow_lead(logic signed [PowW-1:0] value);
    logic [PowLeadW-1:0] lead;
    lead = '0;
    for (int b = 0; b < PowW - 1; b++) begin
      if (value[b]) lead = PowLeadW'(b);
    end
    return lead;
  endfunction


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
    assign prev_we[c] = sym_i.valid && (sym_i.chan == ChanW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        y_re_q[c]  <= '0;
        y_im_q[c]  <= '0;
        h2_re_q[c] <= '0;
        h2_im_q[c] <= '0;
        start_q[c] <= '0;
      end else if (!run_i[c]) begin
        y_re_q[c]  <= '0;
        y_im_q[c]  <= '0;
        h2_re_q[c] <= '0;
        h2_im_q[c] <= '0;
        start_q[c] <= '0;
      end else if (prev_we[c]) begin
        y_re_q[c]  <= sym_i.i;
        y_im_q[c]  <= sym_i.q;
        h2_re_q[c] <= sym_i.h2_i;
        h2_im_q[c] <= sym_i.h2_q;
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
      l1_valid_q <= sym_i.valid;
    end
  end

  // previous halves and symbols of the channel, read through its one-hot copies
  logic      [StartupLog2-1:0] sel_start;
  logic      [     SymIqW-1:0] sel_h2_re;
  logic      [     SymIqW-1:0] sel_h2_im;
  logic      [     SymIqW-1:0] sel_y_re;
  logic      [     SymIqW-1:0] sel_y_im;

  pick_set_t                   start_set;
  pick_set_t                   h2_re_set;
  pick_set_t                   h2_im_set;
  pick_set_t                   y_re_set;
  pick_set_t                   y_im_set;

  always_comb begin
    start_set = '0;
    h2_re_set = '0;
    h2_im_set = '0;
    y_re_set  = '0;
    y_im_set  = '0;
    for (int c = 0; c < NumChan; c++) begin
      start_set[c] = MathW'(start_q[c]);
      h2_re_set[c] = MathW'(h2_re_q[c]);
      h2_im_set[c] = MathW'(h2_im_q[c]);
      y_re_set[c]  = MathW'(y_re_q[c]);
      y_im_set[c]  = MathW'(y_im_q[c]);
    end
  end

  assign sel_start = StartupLog2'(pick_hot(PickMax'(sel_i[0]), start_set));
  assign sel_h2_re = SymIqW'(pick_hot(PickMax'(sel_i[0]), h2_re_set));
  assign sel_h2_im = SymIqW'(pick_hot(PickMax'(sel_i[0]), h2_im_set));
  assign sel_y_re  = SymIqW'(pick_hot(PickMax'(sel_i[1]), y_re_set));
  assign sel_y_im  = SymIqW'(pick_hot(PickMax'(sel_i[1]), y_im_set));

  // middle integral from the middle of the previous symbol to this one's
  always_ff @(posedge clk_i) begin
    l1_chan_q    <= sym_i.chan;
    l1_go_q      <= sel_start[StartupLog2-1:LoopStartLog2] != '0;
    l1_settled_q <= sel_start == '1;
    l1_diff_re_q <= DiffW'(sym_i.i) - DiffW'($signed(sel_y_re));
    l1_diff_im_q <= DiffW'(sym_i.q) - DiffW'($signed(sel_y_im));
    l1_y_re_q    <= sym_i.i;
    l1_y_im_q    <= sym_i.q;
  end

  // Every multiplier operand has a register of its own, because synthesis
  // would otherwise merge the input registers of the products that share an
  // operand and double their load.
  logic signed [       1:0][MidW-1:0] l1_mm_re_q;
  logic signed [       1:0][MidW-1:0] l1_mm_im_q;
  logic signed [SymIqW-1:0]           l1_yy_re_q;
  logic signed [SymIqW-1:0]           l1_yy_im_q;

  // The middle integral of the m d product is one more kept copy, because
  // an unkept one merges with the m m operand and, through it, the input
  // registers of the two multipliers.
  (* keep *)
  always_ff @(posedge clk_i) begin
    l1_mid_re_q <= MidW'($signed(sel_h2_re)) + MidW'(sym_i.h1_i);
    l1_mid_im_q <= MidW'($signed(sel_h2_im)) + MidW'(sym_i.h1_q);
    l1_mm_re_q  <= {2{MidW'($signed(sel_h2_re)) + MidW'(sym_i.h1_i)}};
    l1_mm_im_q  <= {2{MidW'($signed(sel_h2_im)) + MidW'(sym_i.h1_q)}};
    l1_yy_re_q  <= sym_i.i;
    l1_yy_im_q  <= sym_i.q;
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
      .b_i  (MulW'(l1_yy_re_q)),
      .p_o  (yy_re)
  );

  tg_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Stages(TermLat)
  ) u_mul_yy_im (
      .clk_i(clk_i),
      .a_i  (MulW'(l1_y_im_q)),
      .b_i  (MulW'(l1_yy_im_q)),
      .p_o  (yy_im)
  );

  tg_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Stages(TermLat)
  ) u_mul_mm_re (
      .clk_i(clk_i),
      .a_i  (MulW'($signed(l1_mm_re_q[0]))),
      .b_i  (MulW'($signed(l1_mm_re_q[1]))),
      .p_o  (mm_re)
  );

  tg_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Stages(TermLat)
  ) u_mul_mm_im (
      .clk_i(clk_i),
      .a_i  (MulW'($signed(l1_mm_im_q[0]))),
      .b_i  (MulW'($signed(l1_mm_im_q[1]))),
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

  logic                                     l4_valid_q;
  logic        [   ChanW-1:0]               l4_chan_q;
  logic                                     l4_go_q;
  logic signed [    PowW-1:0]               l4_err_q;
  logic signed [    PowW-1:0]               l4_pow_y_q;
  logic signed [    PowW-1:0]               l4_pow_mid_q;
  logic        [PowLeadW-1:0]               l4_lead_q;
  logic        [ NumChan-1:0][PowLeadW-1:0] pow_lead_q;
  logic signed [ NumChan-1:0][    PowW-1:0] pow_fast_q;
  logic signed [ NumChan-1:0][    PowW-1:0] pow_slow_q;
  logic signed [ NumChan-1:0][    PowW-1:0] diff_slow_q;
  logic signed [    PowW-1:0]               l4_fast_q;
  logic signed [    PowW-1:0]               l4_slow_q;
  logic signed [    PowW-1:0]               l4_diff_slow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l4_valid_q <= 1'b0;
    end else begin
      l4_valid_q <= term_valid_q[TermLat];
    end
  end

  always_ff @(posedge clk_i) begin
    l4_chan_q      <= term_chan_q[TermLat];
    l4_go_q        <= term_go_q[TermLat];
    l4_err_q       <= PowW'(md_re) + PowW'(md_im);
    l4_pow_y_q     <= PowW'(yy_re) + PowW'(yy_im);
    l4_pow_mid_q   <= PowW'(mm_re) + PowW'(mm_im);
    l4_lead_q      <= pow_lead_q[term_chan_q[TermLat]];
    l4_fast_q      <= $signed(pow_fast_q[term_chan_q[TermLat]]);
    l4_slow_q      <= $signed(pow_slow_q[term_chan_q[TermLat]]);
    l4_diff_slow_q <= $signed(diff_slow_q[term_chan_q[TermLat]]);
  end

  // ===========================================================================
  // Loop pipeline: power filters and normalized error
  // ===========================================================================

  logic                     l5_valid_q;
  logic        [ ChanW-1:0] l5_chan_q;
  logic signed [  PowW-1:0] l5_fast_q;
  logic signed [  PowW-1:0] l5_slow_q;
  logic signed [  PowW-1:0] l5_diff_slow_q;
  logic signed [  PowW-1:0] l5_fast_step_q;
  logic signed [  PowW-1:0] l5_slow_step_q;
  logic signed [  PowW-1:0] l5_lock_step_q;
  logic signed [  ErrW-1:0] l5_err_q;
  logic signed [ShiftW-1:0] err_scaled;

  assign err_scaled = (ShiftW'(l4_err_q) <<< ErrFrac) >>> l4_lead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l5_valid_q <= 1'b0;
    end else begin
      l5_valid_q <= l4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    l5_chan_q      <= l4_chan_q;
    l5_fast_q      <= l4_fast_q;
    l5_slow_q      <= l4_slow_q;
    l5_diff_slow_q <= l4_diff_slow_q;
    l5_fast_step_q <= l4_pow_y_q - l4_fast_q;
    l5_slow_step_q <= l4_pow_y_q - l4_slow_q;
    l5_lock_step_q <= l4_pow_y_q - l4_pow_mid_q;
    l5_err_q       <= l4_go_q ? ErrW'(sat_sym(MathW'(err_scaled), ErrW)) : '0;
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
      end else if (!run_i[c]) begin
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

  logic                                l7_valid_q;
  logic [   ChanW-1:0]                 l7_chan_q;
  logic [PowLeadW-1:0]                 l7_prop_shift_q;
  logic [PowLeadW-1:0]                 l7_int_shift_q;
  logic                                lock_next;
  logic [ NumChan-1:0]                 lock_q;
  logic [ NumChan-1:0]                 lock_we;
  logic [ NumChan-1:0][NarrowLog2-1:0] held_q;
  logic [ NumChan-1:0]                 narrow;
  logic [ SettleLat:1]                 settled_q;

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

  // copies of the channel for the three wide reads of this stage
  logic [2:0][ChanW-1:0] l7_sel_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l7_sel_q <= '0;
    end else begin
      l7_sel_q <= {3{l6_chan_q}};
    end
  end

  // shifts of the rate correction, from the lock state before this symbol
  logic [PowLeadW-1:0] prop_gain;
  logic [PowLeadW-1:0] int_gain;

  always_comb begin
    if (!lock_q[l6_chan_q]) begin
      prop_gain = PowLeadW'(PropShiftAcq);
      int_gain  = PowLeadW'(IntShiftAcq);
    end else if (!narrow[l6_chan_q]) begin
      prop_gain = PowLeadW'(PropShiftLock);
      int_gain  = PowLeadW'(IntShiftLock);
    end else begin
      prop_gain = PowLeadW'(PropShiftTrack);
      int_gain  = PowLeadW'(IntShiftTrack);
    end
  end

  always_ff @(posedge clk_i) begin
    l7_prop_shift_q <= PowLeadW'(2 * ErrFrac - 1) - PowLeadW'(lead_i[l6_chan_q]) + prop_gain;
    l7_int_shift_q  <= PowLeadW'(2 * ErrFrac - 1) - PowLeadW'(lead_i[l6_chan_q]) + int_gain;
  end

  assign lock_next = settled_q[SettleLat] && (lock_q[l7_chan_q] ? ($signed(
      diff_slow_q[l7_sel_q[0]]
  ) >= ($signed(
      pow_slow_q[l7_sel_q[1]]
  ) >>> LockLeaveShift)) : ($signed(
      diff_slow_q[l7_sel_q[0]]
  ) > ($signed(
      pow_slow_q[l7_sel_q[1]]
  ) >>> LockEnterShift)));

  // ===========================================================================
  // Loop pipeline: rate correction
  // ===========================================================================

  localparam int unsigned RateLat = 2;

  logic signed [ ProdW-1:0] rate_prod;
  logic signed [ShiftW-1:0] rate_prod_ext;

  tg_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Stages(RateLat)
  ) u_mul_rate (
      .clk_i(clk_i),
      .a_i  (l5_err_q),
      .b_i  (MulW'({1'b0, mant_i[l5_chan_q]})),
      .p_o  (rate_prod)
  );

  // both gains narrow once the lock indicator is set
  assign rate_prod_ext = ShiftW'(rate_prod) <<< ErrFrac;
  logic signed [NumChan-1:0][OffW-1:0] integ_q;

  logic                                l8_valid_q;
  logic        [  ChanW-1:0]           l8_chan_q;
  logic signed [   OffW-1:0]           l8_prop_q;
  logic signed [   OffW-1:0]           l8_int_step_q;
  logic signed [   OffW-1:0]           l8_integ_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l8_valid_q <= 1'b0;
    end else begin
      l8_valid_q <= l7_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    l8_chan_q     <= l7_chan_q;
    l8_prop_q     <= OffW'(rate_prod_ext >>> l7_prop_shift_q);
    l8_int_step_q <= OffW'(rate_prod_ext >>> l7_int_shift_q);
    l8_integ_q    <= $signed(integ_q[l7_sel_q[2]]);
  end

  logic                    l9_valid_q;
  logic        [ChanW-1:0] l9_chan_q;
  logic signed [ OffW-1:0] l9_prop_q;
  logic signed [   OffW:0] l9_sum_q;
  logic signed [   OffW:0] l9_limit_q;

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
    l9_sum_q   <= (OffW + 1)'(l8_integ_q) + (OffW + 1)'(l8_int_step_q);
    l9_limit_q <= (OffW + 1)'(word_i[l8_chan_q]) << IntLimitShift;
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

  logic                       l11_valid_q;
  logic        [   ChanW-1:0] l11_chan_q;
  logic signed [    OffW-1:0] l11_offset_q;
  logic        [SymRateW-1:0] l11_word_q;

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
    l11_word_q   <= word_i[l10_chan_q];
  end

  logic [IncW-1:0] inc_next;
  logic [NumChan-1:0][IncW-1:0] inc_q;
  logic [NumChan-1:0] inc_we;

  // The word is read a stage early. A new word clears run_i in the cycle it
  // appears, so the increment written then is the reset value either way.
  assign inc_next = (IncW'(l11_word_q) << (SymPhaseExt + 1)) + IncW'(l11_offset_q);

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
      end else if (!run_i[c]) begin
        lock_q[c]  <= 1'b0;
        integ_q[c] <= '0;
        inc_q[c]   <= IncW'(word_i[c]) << (SymPhaseExt + 1);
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

    // symbols since the lock indicator was set, for the last gain step
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[c] <= '0;
      end else if (!run_i[c]) begin
        held_q[c] <= '0;
      end else if (lock_we[c]) begin
        if (!lock_next) begin
          held_q[c] <= '0;
        end else if (!narrow[c]) begin
          held_q[c] <= held_q[c] + NarrowLog2'(1);
        end
      end
    end

    assign narrow[c] = &held_q[c];
  end

  assign inc_o  = inc_q;
  assign lock_o = lock_q;

  logic unused_bits;

  assign unused_bits = ^{sym_i.timing_lock, sym_i.t_end};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(a_lock_known, lock_o)
  `TG_ASSERT(a_narrow_locked, (narrow & ~lock_q) == '0)
  `TG_ASSERT(a_l7_copies, l7_sel_q == {3{l7_chan_q}})
  `TG_ASSERT_IMPL(a_l11_word, l11_valid_q && run_i[l11_chan_q], l11_word_q == word_i[l11_chan_q])
  // the limit that was applied, as a rate change can replace the word since
  `TG_ASSERT_IMPL(a_integ_limit, l10_valid_q, ((OffW + 1)'(l10_integ_q) <= $past(l9_limit_q)
                  ) && ((OffW + 1)'(l10_integ_q) >= -$past(l9_limit_q)))

endmodule
