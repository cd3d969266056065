// -----------------------------------------------------------------------------
// tg_cloop_symind.sv : symbol-path normalizers and lock indicators
// -----------------------------------------------------------------------------

module tg_cloop_symind
  import tg_pkg::*;
  import tg_cloop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [ChanW-1:0] chan0_i,
    input logic [ChanW-1:0] chan4_i,
    input logic [ChanW-1:0] chan13_i,
    input logic [ChanW-1:0] chan14_i,
    input logic [ChanW-1:0] chan15_i,
    input logic [ChanW-1:0] chan16_i,
    input logic             valid15_i,
    input logic             valid16_i,
    input mod_e             mod16_i,

    input logic signed [NumChan-1:0][SymStateW-1:0] lag_re_i,
    input logic signed [NumChan-1:0][SymStateW-1:0] lag_im_i,
    input logic        [NumChan-1:0][ SymFillW-1:0] lag_fill_i,
    input logic signed [NumChan-1:0][SymStateW-1:0] lock_i,
    input logic        [NumChan-1:0][ SymFillW-1:0] lock_fill_i,

    input logic [NumChan-1:0][ MetricW-1:0] lock_thr_i,
    input logic [NumChan-1:0][ MetricW-1:0] flock_thr_i,
    input logic [NumChan-1:0][SymRateW-1:0] sym_rate_i,
    input logic [NumChan-1:0]               restart_i,
    input logic [NumChan-1:0]               lock_start_i,

    output logic [UnitW-1:0] gain_recip_o,
    output logic [UnitW-1:0] gain_rsqrt_o,

    output logic [NumChan-1:0]              ready_o,
    output logic [NumChan-1:0]              freq_lock_o,
    output logic [NumChan-1:0]              phase_lock_o,
    output logic [NumChan-1:0][MetricW-1:0] lock_metric_o,
    output logic [NumChan-1:0][       15:0] phase_var_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned StateW = SymStateW;
  localparam int unsigned FillW = SymFillW;
  localparam int unsigned LagShift = SymLagShift;
  localparam int unsigned LockShift = SymLockShift;
  localparam int unsigned ArmW = 16;  // |X| in Q1.15
  localparam int unsigned ArmFloorLead = 11;  // floor 1/16
  localparam int unsigned FerrW = 28;  // frequency-error filter, Q1.26
  localparam int unsigned FerrFillW = 14;
  localparam int unsigned FreqShiftMin = 7;
  localparam int unsigned FreqShiftMax = 14;
  localparam int unsigned FreqLeadBase = 13;  // shift is the rate's leading one less this
  localparam logic [FerrW-1:0] FreqSet = FerrW'(2 ** 21);  // 2^-5
  localparam logic [FerrW-1:0] FreqHold = FerrW'(2 ** 22);  // 2^-4

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic logic [StateW-1:0] abs_state(input logic signed [StateW-1:0] value);
    return value[StateW-1] ? StateW'(-value) : StateW'(value);
  endfunction

  // filter length in symbols from the leading one of the rate word, 45 to
  // 90 ms at every rate, and never under 2^7 symbols
  function automatic logic [3:0] freq_shift(input logic [SymRateW-1:0] rate);
    logic [4:0] pos;
    pos = '0;
    for (int i = 0; i < SymRateW; i++) begin
      if (rate[i]) begin
        pos = 5'(i);
      end
    end
    if (pos <= 5'(FreqLeadBase + FreqShiftMin)) begin
      return 4'(FreqShiftMin);
    end else if (pos >= 5'(FreqLeadBase + FreqShiftMax)) begin
      return 4'(FreqShiftMax);
    end
    return 4'(pos - 5'(FreqLeadBase));
  endfunction

  logic signed [NumChan-1:0][    FerrW-1:0] ferr_q;
  logic        [NumChan-1:0][FerrFillW-1:0] ferr_fill_q;

  // ===========================================================================
  // Arm normalizer and frequency metrics
  // ===========================================================================

  // |X| from max(a, 7a/8 + b/2), floored at 1/16. In BPSK and QPSK it reads
  // one, in UQPSK the squared arm factor r^2.
  logic        [ StateW-1:0]                arm_re;
  logic        [ StateW-1:0]                arm_im;
  logic        [ StateW-1:0]                arm_a1_q;
  logic        [ StateW-1:0]                arm_b1_q;
  logic        [ StateW-1:0]                arm_mag2_q;
  logic        [   ArmW-1:0]                arm3_q;
  logic        [        3:0]                arm_lead;
  logic        [        3:0]                arm_lead4_q;
  logic        [ RecipW-1:0]                arm_recip;
  logic        [ RecipW-1:0]                arm_rsqrt;
  logic        [ RecipW-1:0]                arm_recip4_q;
  logic        [ RecipW-1:0]                arm_rsqrt4_q;
  logic        [  UnitW-1:0]                gain_recip5_q;
  logic        [  UnitW-1:0]                gain_rsqrt5_q;
  logic        [        3:0]                arm_k;
  logic        [        3:0]                arm_h;

  assign arm_re = abs_state($signed(lag_re_i[chan0_i]));
  assign arm_im = abs_state($signed(lag_im_i[chan0_i]));

  always_ff @(posedge clk_i) begin
    arm_a1_q <= (arm_re > arm_im) ? arm_re : arm_im;
    arm_b1_q <= (arm_re > arm_im) ? arm_im : arm_re;
    arm_mag2_q <= (arm_a1_q - (arm_a1_q >> 3) + (arm_b1_q >> 1) > arm_a1_q) ?
        arm_a1_q - (arm_a1_q >> 3) + (arm_b1_q >> 1) : arm_a1_q;
    // Q8.19 to Q1.15, clamped to [1/16, 2)
    if ((arm_mag2_q >> 4) >= StateW'(2 ** ArmW)) begin
      arm3_q <= '1;
    end else if ((arm_mag2_q >> 4) < StateW'(2 ** ArmFloorLead)) begin
      arm3_q <= ArmW'(2 ** ArmFloorLead);
    end else begin
      arm3_q <= ArmW'(arm_mag2_q >> 4);
    end
    arm_lead4_q  <= arm_lead;
    arm_recip4_q <= arm_recip;
    arm_rsqrt4_q <= arm_rsqrt;
  end

  assign arm_lead = lead16(arm3_q);
  assign arm_k    = 4'd15 - arm_lead4_q;
  assign arm_h    = (arm_k + 4'd1) >> 1;

  tg_cloop_recip_rom u_arm_rom (
      .index_i(RecipIdxW'((arm3_q << (4'd15 - arm_lead)) >> (15 - RecipIdxW))),
      .odd_i  (arm_lead[0] == 1'b0),
      .recip_o(arm_recip),
      .rsqrt_o(arm_rsqrt)
  );

  // 1/|X| and 1/sqrt(|X|) in Q5.12
  always_ff @(posedge clk_i) begin
    gain_recip5_q <= UnitW'(arm_recip4_q >> (4'd4 - arm_k));
    gain_rsqrt5_q <= UnitW'(arm_rsqrt4_q >> (4'd4 - arm_h));
  end

  assign gain_recip_o = gain_recip5_q;
  assign gain_rsqrt_o = gain_rsqrt5_q;

  // Re(X) / |X|, about cos(P dtheta), and Im(X) / |X|, about sin(P dtheta)
  logic signed [    UnitW-1:0] freq_a5_q;
  logic signed [    UnitW-1:0] freq_b5_q;
  logic signed [2*UnitW+1-1:0] freq_prod;
  logic signed [2*UnitW+1-1:0] sine_prod;

  always_ff @(posedge clk_i) begin
    freq_a5_q <= sat_unit(64'($signed(lag_re_i[chan4_i])) >>> 3);
    freq_b5_q <= sat_unit(64'($signed(lag_im_i[chan4_i])) >>> 3);
  end

  tg_mul #(
      .AW    (UnitW),
      .BW    (UnitW + 1),
      .Stages(2)
  ) u_sine_mul (
      .clk_i(clk_i),
      .a_i  (freq_b5_q),
      .b_i  ({1'b0, gain_recip5_q}),
      .p_o  (sine_prod)
  );

  tg_mul #(
      .AW    (UnitW),
      .BW    (UnitW + 1),
      .Stages(2)
  ) u_freq_mul (
      .clk_i(clk_i),
      .a_i  (freq_a5_q),
      .b_i  ({1'b0, gain_recip5_q}),
      .p_o  (freq_prod)
  );


  // Q6.28 to Q1.14
  logic signed [MetricW-1:0] fmetric8_q;
  logic signed [MetricW-1:0] fmetric_d_q[16:9];
  logic signed [MetricW-1:0] smetric8_q;
  logic signed [MetricW-1:0] smetric_d_q[14:9];

  always_ff @(posedge clk_i) begin
    fmetric8_q     <= sat_metric(64'(freq_prod) >>> 14);
    fmetric_d_q[9] <= fmetric8_q;
    for (int s = 10; s <= 16; s++) begin
      fmetric_d_q[s] <= fmetric_d_q[s-1];
    end
    smetric8_q     <= sat_metric(64'(sine_prod) >>> 14);
    smetric_d_q[9] <= smetric8_q;
    for (int s = 10; s <= 14; s++) begin
      smetric_d_q[s] <= smetric_d_q[s-1];
    end
  end

  // ===========================================================================
  // Frequency-error filter
  // ===========================================================================

  // Im(Xf) / |Xf| is filtered once the lag filter has reached half length
  logic        [      3:0] fshift14_q;
  logic        [      3:0] fshift15_q;
  logic        [      3:0] fshift16_q;
  logic signed [  FerrW:0] ferr_diff15_q;
  logic        [FerrW-1:0] ferr_abs15_q;
  logic        [FerrW-1:0] ferr_abs16_q;
  logic signed [FerrW-1:0] ferr_now;
  logic signed [FerrW-1:0] ferr_step;
  logic        [      3:0] ferr_gear15_q;

  assign ferr_now = $signed(ferr_q[chan14_i]);

  always_ff @(posedge clk_i) begin
    fshift14_q    <= freq_shift(sym_rate_i[chan13_i]);
    fshift15_q    <= fshift14_q;
    fshift16_q    <= fshift15_q;
    ferr_diff15_q <= ((FerrW + 1)'(smetric_d_q[14]) <<< 12) - (FerrW + 1)'(ferr_now);
    ferr_abs15_q  <= ferr_now[FerrW-1] ? FerrW'(-ferr_now) : FerrW'(ferr_now);
    ferr_abs16_q  <= ferr_abs15_q;
  end

  // The gear is taken a cycle ahead, off the path into the add. A restart in
  // between is harmless, because the lag filter restarts with it and blocks
  // the next write for 128 symbols.
  always_ff @(posedge clk_i) begin
    ferr_gear15_q <= gear(GearCountW'(ferr_fill_q[chan14_i]), fshift14_q);
  end

  assign ferr_step = FerrW'(ferr_diff15_q >>> ferr_gear15_q);

  for (genvar c = 0; c < NumChan; c++) begin : g_ferr
    logic ferr_we;

    assign ferr_we = valid15_i && chan15_i == ChanW'(c) &&
        lag_fill_i[c] >= FillW'(2 ** (LagShift - 1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ferr_q[c]      <= '0;
        ferr_fill_q[c] <= '0;
      end else if (restart_i[c]) begin
        ferr_fill_q[c] <= '0;
      end else if (ferr_we) begin
        ferr_q[c] <= $signed(ferr_q[c]) + ferr_step;
        if (ferr_fill_q[c] != '1) begin
          ferr_fill_q[c] <= ferr_fill_q[c] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Lock indicators
  // ===========================================================================

  // lock filter Q8.19 to Q1.14, saturated
  logic signed [MetricW-1:0] metric16;
  logic signed [       31:0] lock_wide;
  logic signed [MetricW-1:0] lock_hold;
  logic signed [MetricW-1:0] lock_thr;
  logic        [       15:0] var_full;

  assign lock_wide = 32'($signed(lock_i[chan16_i]) >>> 5);
  assign metric16  = (lock_wide > 32'sd32767) ? 16'sd32767 :
      (lock_wide < -32'sd32768) ? -16'sd32768 : lock_wide[MetricW-1:0];
  assign lock_thr = $signed(lock_thr_i[chan16_i]);
  assign lock_hold = phase_lock_o[chan16_i] ? lock_thr - (lock_thr >>> 2) : lock_thr;
  assign var_full = (metric16 >= 16'sd16384) ? 16'd0 : 16'(17'sd16384 - 17'(metric16));

  for (genvar c = 0; c < NumChan; c++) begin : g_flag
    logic flag_we;
    logic lock_full;
    logic lag_full;
    logic ferr_full;
    logic ferr_set;
    logic ferr_hold;
    logic fmetric_pass;
    logic freq_keep;

    // filters at full length
    assign flag_we = valid16_i && chan16_i == ChanW'(c);
    assign lock_full = lock_fill_i[c] >= FillW'(2 ** (LockShift - 1));
    assign lag_full = lag_fill_i[c] >= FillW'(2 ** (LagShift - 1));
    assign ferr_full = ferr_fill_q[c] >= FerrFillW'(1 << (fshift16_q - 4'd1));
    assign ferr_set = ferr_abs16_q <= FreqSet;
    assign ferr_hold = ferr_abs16_q <= FreqHold;
    assign fmetric_pass = fmetric_d_q[16] >= $signed(flock_thr_i[c]);

    // Phase lock alone holds freq_lock. In QPSK near 5 dB Es/N0 the noise of
    // E and of the cos metric crosses their levels in a large share of symbols.
    assign freq_keep = freq_lock_o[c] && (phase_lock_o[c] || (fmetric_pass && ferr_hold));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_metric_o[c] <= '0;
        ready_o[c]       <= 1'b0;
        phase_lock_o[c]  <= 1'b0;
        freq_lock_o[c]   <= 1'b0;
        phase_var_o[c]   <= '0;
      end else if (restart_i[c]) begin
        ready_o[c]      <= 1'b0;
        phase_lock_o[c] <= 1'b0;
        freq_lock_o[c]  <= 1'b0;
      end else if (lock_start_i[c]) begin
        ready_o[c]      <= 1'b0;
        phase_lock_o[c] <= 1'b0;
      end else if (flag_we) begin
        lock_metric_o[c] <= metric16;
        ready_o[c] <= lock_full && lag_full && ferr_full;
        phase_lock_o[c] <= lock_full && metric16 >= lock_hold;
        freq_lock_o[c] <= lag_full && ferr_full && ((fmetric_pass && ferr_set) || freq_keep);
        // (1 - m) / 2 in BPSK and UQPSK, (1 - m) / 8 in QPSK, Q4.12
        phase_var_o[c] <= (mod16_i == ModQpsk) ? var_full >> 5 : var_full >> 3;
      end
    end
  end


  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_arm_floor, arm3_q >= ArmW'(2 ** ArmFloorLead) || $isunknown(arm3_q))
  // gear taken a cycle ahead equals the present one at every write
  logic [3:0] ferr_gear_now;
  logic       ferr_open;

  assign ferr_gear_now = gear(GearCountW'(ferr_fill_q[chan15_i]), fshift15_q);
  assign ferr_open = lag_fill_i[chan15_i] >= FillW'(2 ** (LagShift - 1));

  `TG_ASSERT(a_ferr_gear_current, !valid15_i || !ferr_open || ferr_gear15_q == ferr_gear_now)
  `TG_ASSERT_KNOWN(a_flags_known, {freq_lock_o, phase_lock_o})

  // the filter moves a fraction of the way to a bounded input
  for (genvar c = 0; c < NumChan; c++) begin : g_no_wrap
    logic signed [FerrW:0] ferr_sum;

    assign ferr_sum = (FerrW + 1)'($signed(ferr_q[c])) + (FerrW + 1)'(ferr_step);

    `TG_ASSERT(a_ferr_no_wrap, !g_ferr[c].ferr_we || ferr_sum[FerrW] == ferr_sum[FerrW-1])
  end

endmodule
