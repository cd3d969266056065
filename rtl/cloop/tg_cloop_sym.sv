// -----------------------------------------------------------------------------
// tg_cloop_sym.sv : symbol-rate discriminator terms
// -----------------------------------------------------------------------------

module tg_cloop_sym
  import tg_pkg::*;
  import tg_cloop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sym_iq_t                                   sym_i,
    input demod_status_t [NumChan-1:0]               demod_i,
    input mod_e          [NumChan-1:0]               mod_i,
    input loop_mode_e    [NumChan-1:0]               mode_i,
    input logic          [NumChan-1:0][ MetricW-1:0] lock_thr_i,
    input logic          [NumChan-1:0][ MetricW-1:0] flock_thr_i,
    input logic          [NumChan-1:0][SymRateW-1:0] sym_rate_i,

    input logic [NumChan-1:0] restart_i,
    input logic [NumChan-1:0] lock_start_i,

    output sym_contrib_t contrib_o,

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

  localparam int unsigned HalfProdW = SymIqW + RecipW + 1;
  localparam int unsigned SqW = 2 * UnitW;
  localparam int unsigned StateW = SymStateW;
  localparam int unsigned StateShift = 10;  // Q8.9 input to state
  localparam int unsigned LagShift = SymLagShift;
  localparam int unsigned LockShift = SymLockShift;
  localparam int unsigned FillW = SymFillW;
  localparam int unsigned KayW = 3;
  localparam int unsigned KaySumW = 28;
  localparam int unsigned WeightW = 7;
  localparam int unsigned Depth = 20;  // symbol register to contribution
  localparam int unsigned LastValid = Depth - 2;
  localparam int unsigned LastMod = Depth - 3;

  // Kay weights for N = 8, scaled to sum to 128
  localparam logic [6:0][WeightW-1:0] KayWeight = {7'd11, 7'd18, 7'd23, 7'd24, 7'd23, 7'd18, 7'd11};

  // largest lock filter input, Q9.8
  localparam logic signed [UnitW-1:0] LockMax = UnitW'(2 ** (StateW - 12) - 1);

  // gains Q5.12
  localparam logic [UnitW-1:0] GainOne = UnitW'(4096);

  // ===========================================================================
  // Functions
  // ===========================================================================

  // The lock filter holds Q8.19, one integer bit fewer than z, so its input is
  // limited to +-128. The lag and lock states are cleared at each start, so
  // the first update loads the input exactly and no later one can leave the
  // input's range.
  function automatic logic signed [UnitW-1:0] sat_lock(input logic signed [UnitW-1:0] value);
    if (value > LockMax) begin
      return LockMax;
    end
    if (value < -LockMax - 1) begin
      return -LockMax - 1;
    end
    return value;
  endfunction

  // ===========================================================================
  // Per-channel state
  // ===========================================================================

  logic signed [NumChan-1:0][  UnitW-1:0] zprev_re_q;
  logic signed [NumChan-1:0][  UnitW-1:0] zprev_im_q;
  logic        [NumChan-1:0]              zprev_ok_q;
  mod_e        [NumChan-1:0]              zprev_mod_q;
  logic        [NumChan-1:0][   KayW-1:0] kay_n_q;
  logic signed [NumChan-1:0][KaySumW-1:0] kay_sum_q;
  logic signed [NumChan-1:0][ StateW-1:0] lag_re_q;
  logic signed [NumChan-1:0][ StateW-1:0] lag_im_q;
  logic signed [NumChan-1:0][ StateW-1:0] lock_q;
  logic        [NumChan-1:0][  FillW-1:0] lag_fill_q;
  logic        [NumChan-1:0][  FillW-1:0] lock_fill_q;

  // ===========================================================================
  // Symbol register and amplitude reciprocal
  // ===========================================================================

  // The whole symbol is formed from its halves after normalization, so i and
  // q are not read. Timing lock is sequenced by the supervisor.
  logic                                   unused_sym;
  assign unused_sym = ^{sym_i.i, sym_i.q, sym_i.timing_lock, sym_i.t_end};

  logic       [  LastValid:0]             valid_q;
  logic       [      Depth:0][ ChanW-1:0] chan_q;
  mod_e       [    LastMod:0]             mod_q;
  loop_mode_e [      Depth:0]             mode_q;
  logic       [          3:0][SymIqW-1:0] half_q;
  logic       [         15:0]             amp_q;
  logic       [          3:0][SymIqW-1:0] half1_q;
  logic       [          3:0][SymIqW-1:0] half2_q;
  logic       [          3:0]             lead1_q;
  logic       [          3:0]             lead2_q;
  logic       [          3:0]             lead3_q;
  logic       [          3:0]             lead4_q;
  logic       [RecipIdxW-1:0]             index1_q;
  logic       [   RecipW-1:0]             recip2_q;
  logic       [   RecipW-1:0]             recip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LastValid-1:0], sym_i.valid && mod_i[sym_i.chan] != ModPm};
    end
  end

  always_ff @(posedge clk_i) begin
    chan_q <= {chan_q[Depth-1:0], sym_i.chan};
    mod_q  <= {mod_q[LastMod-1:0], mod_i[sym_i.chan]};
    mode_q <= {mode_q[Depth-1:0], mode_i[sym_i.chan]};
    half_q <= {sym_i.h2_q, sym_i.h2_i, sym_i.h1_q, sym_i.h1_i};
    amp_q  <= demod_i[sym_i.chan].amp;
  end

  // 1/S from the table, S = m 2^lead
  logic [3:0] amp_lead;

  assign amp_lead = lead16(amp_q);

  always_ff @(posedge clk_i) begin
    half1_q  <= half_q;
    lead1_q  <= amp_lead;
    index1_q <= RecipIdxW'((amp_q << (4'd15 - amp_lead)) >> (15 - RecipIdxW));
    half2_q  <= half1_q;
    lead2_q  <= lead1_q;
    recip2_q <= (amp_q == '0) ? '0 : recip;
    lead3_q  <= lead2_q;
    lead4_q  <= lead3_q;
  end

  // the square-root output serves the arm normalizer below
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RecipW-1:0] amp_rsqrt;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_cloop_recip_rom u_amp_rom (
      .index_i(index1_q),
      .odd_i  (1'b0),
      .recip_o(recip),
      .rsqrt_o(amp_rsqrt)
  );

  // ===========================================================================
  // Halves normalized by S
  // ===========================================================================

  logic signed [3:0][HalfProdW-1:0] half_prod;
  logic signed [3:0][    UnitW-1:0] unit5_q;
  logic signed [1:0][    UnitW-1:0] y6_q;
  logic signed [3:0][    UnitW-1:0] unit6_q;

  for (genvar k = 0; k < 4; k++) begin : g_norm_mul
    tg_mul #(
        .AW    (SymIqW),
        .BW    (RecipW + 1),
        .Stages(2)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  (half2_q[k]),
        .b_i  ({1'b0, recip2_q}),
        .p_o  (half_prod[k])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 4; k++) begin
      unit5_q[k] <= sat_unit(64'($signed(half_prod[k])) >>> (5'(lead4_q) + 5'd2));
    end
    y6_q[0] <= sat_unit(64'($signed(unit5_q[0])) + 64'($signed(unit5_q[2])));
    y6_q[1] <= sat_unit(64'($signed(unit5_q[1])) + 64'($signed(unit5_q[3])));
    unit6_q <= unit5_q;
  end

  // ===========================================================================
  // Squares and half-symbol cross product
  // ===========================================================================

  logic signed [4:0][UnitW-1:0] sa;
  logic signed [4:0][UnitW-1:0] sb;
  logic signed [4:0][  SqW-1:0] sp;

  assign sa = {unit6_q[2], unit6_q[3], y6_q[0], y6_q[1], y6_q[0]};
  assign sb = {unit6_q[1], unit6_q[0], y6_q[1], y6_q[1], y6_q[0]};

  for (genvar k = 0; k < 5; k++) begin : g_sq_mul
    tg_mul #(
        .AW    (UnitW),
        .BW    (UnitW),
        .Stages(2)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  (sa[k]),
        .b_i  (sb[k]),
        .p_o  (sp[k])
    );
  end

  logic signed [      1:0][UnitW-1:0] y7_q;
  logic signed [UnitW-1:0]            y2_re9_q;
  logic signed [UnitW-1:0]            y2_im9_q;
  logic signed [UnitW-1:0]            costas9_q;
  logic signed [UnitW-1:0]            wide9_q;
  logic signed [UnitW-1:0]            power9_q;
  logic signed [  UnitW:0]            sign_prod;

  // BPSK Q sign(I), QPSK Q sign(I) - I sign(Q), both Q3.14, negations a
  // stage ahead of the difference
  logic signed [  UnitW:0]            q_sign8_q;
  logic signed [  UnitW:0]            i_sign8_q;

  always_ff @(posedge clk_i) begin
    q_sign8_q <= y7_q[0][UnitW-1] ? -(UnitW + 1)'($signed(
        y7_q[1]
    )) : (UnitW + 1)'($signed(
        y7_q[1]
    ));
    i_sign8_q <= (mod_q[7] != ModQpsk) ? '0 : y7_q[1][UnitW-1] ? -(UnitW + 1)'($signed(
        y7_q[0]
    )) : (UnitW + 1)'($signed(
        y7_q[0]
    ));
  end

  assign sign_prod = (UnitW + 1)'(q_sign8_q - i_sign8_q);

  always_ff @(posedge clk_i) begin
    y7_q     <= y6_q;
    // y^2 in Q6.11
    y2_re9_q <= sat_unit((64'($signed(sp[0])) - 64'($signed(sp[1]))) >>> 17);
    y2_im9_q <= sat_unit(64'($signed(sp[2])) >>> 16);
    // |y|^2 in Q6.11
    power9_q <= sat_unit((64'($signed(sp[0])) + 64'($signed(sp[1]))) >>> 17);
    // 4 Im(h2 conj(h1)) in Q4.13
    wide9_q  <= sat_unit((64'($signed(sp[3])) - 64'($signed(sp[4]))) >>> 13);
    // UQPSK I Q in Q4.13 is Im(y^2) Q6.11 shifted left by one
    if (mod_q[8] == ModUqpsk) begin
      costas9_q <= sat_unit(64'($signed(sp[2])) >>> 15);
    end else begin
      costas9_q <= sat_unit(64'(sign_prod) >>> 1);
    end
  end

  // ===========================================================================
  // Fourth power and data-free symbol z
  // ===========================================================================

  logic signed [2:0][UnitW-1:0] fa;
  logic signed [2:0][UnitW-1:0] fb;
  logic signed [2:0][  SqW-1:0] fp;

  assign fa = {y2_re9_q, y2_im9_q, y2_re9_q};
  assign fb = {y2_im9_q, y2_im9_q, y2_re9_q};

  for (genvar k = 0; k < 3; k++) begin : g_fourth_mul
    tg_mul #(
        .AW    (UnitW),
        .BW    (UnitW),
        .Stages(2)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  (fa[k]),
        .b_i  (fb[k]),
        .p_o  (fp[k])
    );
  end

  logic signed [UnitW-1:0] y2_re10_q;
  logic signed [UnitW-1:0] y2_im10_q;
  logic signed [UnitW-1:0] y2_re11_q;
  logic signed [UnitW-1:0] y2_im11_q;
  logic signed [UnitW-1:0] z_re12_q;
  logic signed [UnitW-1:0] z_im12_q;

  // z in Q9.8; the QPSK fourth power is negated so that z reads +1 in lock
  always_ff @(posedge clk_i) begin
    y2_re10_q <= y2_re9_q;
    y2_im10_q <= y2_im9_q;
    y2_re11_q <= y2_re10_q;
    y2_im11_q <= y2_im10_q;
    if (mod_q[11] == ModQpsk) begin
      z_re12_q <= sat_unit((64'($signed(fp[1])) - 64'($signed(fp[0]))) >>> 14);
      z_im12_q <= sat_unit(-(64'($signed(fp[2])) >>> 13));
    end else begin
      z_re12_q <= y2_re11_q >>> 3;
      z_im12_q <= y2_im11_q >>> 3;
    end
  end

  // ===========================================================================
  // Lag product of successive z
  // ===========================================================================

  logic signed [UnitW-1:0] prev_re;
  logic signed [UnitW-1:0] prev_im;
  logic                    prev_ok;

  assign prev_re = zprev_re_q[chan_q[12]];
  assign prev_im = zprev_im_q[chan_q[12]];
  assign prev_ok = zprev_ok_q[chan_q[12]] && zprev_mod_q[chan_q[12]] == mod_q[12];

  logic signed [3:0][UnitW-1:0] la;
  logic signed [3:0][UnitW-1:0] lb;
  logic signed [3:0][  SqW-1:0] lp;

  assign la = {z_re12_q, z_im12_q, z_im12_q, z_re12_q};
  assign lb = {prev_im, prev_re, prev_im, prev_re};

  for (genvar k = 0; k < 4; k++) begin : g_lag_mul
    tg_mul #(
        .AW    (UnitW),
        .BW    (UnitW),
        .Stages(2)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  (la[k]),
        .b_i  (lb[k]),
        .p_o  (lp[k])
    );
  end

  logic                    lag_ok13_q;
  logic                    lag_ok14_q;
  logic signed [UnitW-1:0] z_re13_q;
  logic signed [ StateW:0] lock_diff14_q;
  logic signed [UnitW-1:0] x_re15_q;
  logic signed [UnitW-1:0] x_im15_q;
  logic                    lag_ok15_q;

  // X = z conj(z_prev) in Q8.9
  always_ff @(posedge clk_i) begin
    lag_ok13_q <= prev_ok;
    lag_ok14_q <= lag_ok13_q;
    lag_ok15_q <= lag_ok14_q;
    z_re13_q <= sat_lock(z_re12_q);
    lock_diff14_q <= (StateW + 1)'(z_re13_q) * (StateW + 1)'(2 ** 11) - (StateW + 1)'($signed(
        lock_q[chan_q[13]]
    ));
    x_re15_q <= sat_unit((64'($signed(lp[0])) + 64'($signed(lp[1]))) >>> 7);
    x_im15_q <= sat_unit((64'($signed(lp[2])) - 64'($signed(lp[3]))) >>> 7);
  end

  // ===========================================================================
  // Weighted phase difference over eight z
  // ===========================================================================

  logic        [       KayW-1:0] kay_n;
  logic signed [UnitW+WeightW:0] kay_prod;

  assign kay_n = kay_n_q[chan_q[15]];

  tg_mul #(
      .AW    (UnitW),
      .BW    (WeightW + 1),
      .Stages(2)
  ) u_kay_mul (
      .clk_i(clk_i),
      .a_i  (x_im15_q),
      .b_i  ({1'b0, KayWeight[kay_n]}),
      .p_o  (kay_prod)
  );

  logic signed [StateW:0] lag_diff_re16_q;
  logic signed [StateW:0] lag_diff_im16_q;
  logic                   lag_ok16_q;
  logic                   lag_ok17_q;
  logic        [KayW-1:0] kay_n16_q;
  logic        [KayW-1:0] kay_n17_q;

  always_ff @(posedge clk_i) begin
    lag_diff_re16_q <= (StateW + 1)'(x_re15_q) * (StateW + 1)'(2 ** StateShift) -
        (StateW + 1)'($signed(
        lag_re_q[chan_q[15]]
    ));
    lag_diff_im16_q <= (StateW + 1)'(x_im15_q) * (StateW + 1)'(2 ** StateShift) -
        (StateW + 1)'($signed(
        lag_im_q[chan_q[15]]
    ));
    lag_ok16_q <= lag_ok15_q;
    lag_ok17_q <= lag_ok16_q;
    kay_n16_q <= kay_n;
    kay_n17_q <= kay_n16_q;
  end

  logic signed [KaySumW-1:0] kay_next;
  logic                      kay_done;

  assign kay_next = ((kay_n17_q == '0) ? '0 : $signed(kay_sum_q[chan_q[17]])) + KaySumW'(kay_prod);
  assign kay_done = valid_q[17] && lag_ok17_q && kay_n17_q == KayW'(6);

  // ===========================================================================
  // Normalizers and lock indicators
  // ===========================================================================

  logic [UnitW-1:0] gain_recip5_q;
  logic [UnitW-1:0] gain_rsqrt5_q;

  tg_cloop_symind u_ind (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .chan0_i      (chan_q[0]),
      .chan4_i      (chan_q[4]),
      .chan13_i     (chan_q[13]),
      .chan14_i     (chan_q[14]),
      .chan15_i     (chan_q[15]),
      .chan16_i     (chan_q[16]),
      .valid15_i    (valid_q[15]),
      .valid16_i    (valid_q[16]),
      .mod16_i      (mod_q[16]),
      .lag_re_i     (lag_re_q),
      .lag_im_i     (lag_im_q),
      .lag_fill_i   (lag_fill_q),
      .lock_i       (lock_q),
      .lock_fill_i  (lock_fill_q),
      .lock_thr_i   (lock_thr_i),
      .flock_thr_i  (flock_thr_i),
      .sym_rate_i   (sym_rate_i),
      .restart_i    (restart_i),
      .lock_start_i (lock_start_i),
      .gain_recip_o (gain_recip5_q),
      .gain_rsqrt_o (gain_rsqrt5_q),
      .ready_o      (ready_o),
      .freq_lock_o  (freq_lock_o),
      .phase_lock_o (phase_lock_o),
      .lock_metric_o(lock_metric_o),
      .phase_var_o  (phase_var_o)
  );

  // ===========================================================================
  // Decision-directed slope correction
  // ===========================================================================

  logic [SnrGainW-1:0] snr_bpsk17_q;
  logic [SnrGainW-1:0] snr_qpsk17_q;

  tg_cloop_snr u_snr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .power_valid_i(valid_q[9]),
      .power_chan_i (chan_q[9]),
      .power_i      (power9_q),
      .query_chan_i (chan_q[15]),
      .bpsk_o       (snr_bpsk17_q),
      .qpsk_o       (snr_qpsk17_q)
  );

  // ===========================================================================
  // Contribution: value times gain
  // ===========================================================================

  logic signed [ Depth:10][UnitW-1:0] costas_d_q;
  logic signed [ Depth:10][UnitW-1:0] wide_d_q;
  logic        [  Depth:6][UnitW-1:0] recip_d_q;
  logic        [  Depth:6][UnitW-1:0] rsqrt_d_q;
  logic signed [UnitW-1:0]            value18_q;
  logic        [UnitW-1:0]            gain18_q;
  logic                               use18_q;

  always_ff @(posedge clk_i) begin
    costas_d_q[10] <= costas9_q;
    wide_d_q[10]   <= wide9_q;
    recip_d_q[6]   <= gain_recip5_q;
    rsqrt_d_q[6]   <= gain_rsqrt5_q;
    for (int s = 11; s <= Depth; s++) begin
      costas_d_q[s] <= costas_d_q[s-1];
      wide_d_q[s]   <= wide_d_q[s-1];
    end
    for (int s = 7; s <= Depth; s++) begin
      recip_d_q[s] <= recip_d_q[s-1];
      rsqrt_d_q[s] <= rsqrt_d_q[s-1];
    end
  end

  // operands selected by mode and modulation, then one multiply
  always_ff @(posedge clk_i) begin
    use18_q   <= 1'b0;
    value18_q <= '0;
    gain18_q  <= GainOne;
    unique case (mode_q[17])
      LoopCostas: begin
        use18_q <= valid_q[17];
        value18_q <= costas_d_q[17];
        gain18_q  <= (mod_q[17] == ModUqpsk) ? rsqrt_d_q[17] :
                     (mod_q[17] == ModQpsk) ? UnitW'(snr_qpsk17_q) : UnitW'(snr_bpsk17_q);
      end
      LoopFllWide: begin
        use18_q   <= valid_q[17];
        value18_q <= wide_d_q[17];
      end
      LoopFllNarrow: begin
        use18_q   <= kay_done;
        // A quarter of the term is carried, so that the noise peaks of z^2 at
        // a low Es/N0 pass up to 64 instead of being clipped at 16, which
        // would lower the gain. Weights sum to 128, Q8.9 to Q4.13.
        value18_q <= sat_unit(64'(kay_next) >>> 5);
        gain18_q  <= (mod_q[17] == ModUqpsk) ? recip_d_q[17] : GainOne;
      end
      default: begin
      end
    endcase
  end

  logic signed [2*UnitW:0] contrib_prod;

  tg_mul #(
      .AW    (UnitW),
      .BW    (UnitW + 1),
      .Stages(2)
  ) u_gain_mul (
      .clk_i(clk_i),
      .a_i  (value18_q),
      .b_i  ({1'b0, gain18_q}),
      .p_o  (contrib_prod)
  );

  logic [1:0] use_d_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_d_q   <= '0;
      contrib_o <= '0;
    end else begin
      use_d_q         <= {use_d_q[0], use18_q && valid_q[18]};
      contrib_o.valid <= use_d_q[1];
      contrib_o.chan  <= chan_q[Depth];
      contrib_o.mode  <= mode_q[Depth];
      contrib_o.value <= sat_unit(64'(contrib_prod) >>> 12);
    end
  end

  // ===========================================================================
  // Per-channel state write-back
  // ===========================================================================

  logic signed [StateW-1:0] lag_step_re;
  logic signed [StateW-1:0] lag_step_im;
  logic signed [StateW-1:0] lock_step;
  logic        [       3:0] lag_gear16_q;
  logic        [       3:0] lock_gear14_q;
  logic        [       3:0] lag_gear15;
  logic        [       3:0] lock_gear13;

  // The gears are taken a stage ahead, off the path into the adds. A restart
  // in that stage clears the fill before the write, so it gives gear zero and
  // the first symbol after it is still loaded exactly.
  assign lag_gear15  = gear(GearCountW'(lag_fill_q[chan_q[15]]), 4'(LagShift));
  assign lock_gear13 = gear(GearCountW'(lock_fill_q[chan_q[13]]), 4'(LockShift));

  always_ff @(posedge clk_i) begin
    lag_gear16_q  <= restart_i[chan_q[15]] ? 4'd0 : lag_gear15;
    lock_gear14_q <= (restart_i[chan_q[13]] || lock_start_i[chan_q[13]]) ? 4'd0 : lock_gear13;
  end

  assign lag_step_re = StateW'(lag_diff_re16_q >>> lag_gear16_q);
  assign lag_step_im = StateW'(lag_diff_im16_q >>> lag_gear16_q);
  assign lock_step   = StateW'(lock_diff14_q >>> lock_gear14_q);

  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    logic z_we;
    logic kay_we;
    logic lag_we;
    logic lock_we;

    assign z_we    = valid_q[12] && chan_q[12] == ChanW'(c);
    assign kay_we  = valid_q[17] && lag_ok17_q && chan_q[17] == ChanW'(c);
    assign lag_we  = valid_q[16] && lag_ok16_q && chan_q[16] == ChanW'(c);
    assign lock_we = valid_q[14] && chan_q[14] == ChanW'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        zprev_re_q[c]  <= '0;
        zprev_im_q[c]  <= '0;
        zprev_ok_q[c]  <= 1'b0;
        zprev_mod_q[c] <= ModPm;
        kay_n_q[c]     <= '0;
        kay_sum_q[c]   <= '0;
        lag_re_q[c]    <= '0;
        lag_im_q[c]    <= '0;
        lag_fill_q[c]  <= '0;
      end else if (restart_i[c]) begin
        zprev_ok_q[c] <= 1'b0;
        kay_n_q[c]    <= '0;
        lag_re_q[c]   <= '0;
        lag_im_q[c]   <= '0;
        lag_fill_q[c] <= '0;
      end else begin
        if (z_we) begin
          zprev_re_q[c]  <= z_re12_q;
          zprev_im_q[c]  <= z_im12_q;
          zprev_ok_q[c]  <= 1'b1;
          zprev_mod_q[c] <= mod_q[12];
        end
        if (kay_we) begin
          kay_sum_q[c] <= kay_next;
          kay_n_q[c]   <= (kay_n17_q == KayW'(6)) ? '0 : kay_n17_q + 1'b1;
        end
        if (lag_we) begin
          lag_re_q[c] <= $signed(lag_re_q[c]) + lag_step_re;
          lag_im_q[c] <= $signed(lag_im_q[c]) + lag_step_im;
          if (lag_fill_q[c] != '1) begin
            lag_fill_q[c] <= lag_fill_q[c] + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_q[c]      <= '0;
        lock_fill_q[c] <= '0;
      end else if (restart_i[c] || lock_start_i[c]) begin
        lock_q[c]      <= '0;
        lock_fill_q[c] <= '0;
      end else if (lock_we) begin
        lock_q[c] <= $signed(lock_q[c]) + lock_step;
        if (lock_fill_q[c] != '1) begin
          lock_fill_q[c] <= lock_fill_q[c] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(a_contrib_known, contrib_o.valid)

  // gears taken a stage ahead equal the present ones at every write
  logic [3:0] lag_gear_now;
  logic [3:0] lock_gear_now;

  assign lag_gear_now  = gear(GearCountW'(lag_fill_q[chan_q[16]]), 4'(LagShift));
  assign lock_gear_now = gear(GearCountW'(lock_fill_q[chan_q[14]]), 4'(LockShift));

  `TG_ASSERT(a_lag_gear_current, !(valid_q[16] && lag_ok16_q) || lag_gear16_q == lag_gear_now)
  `TG_ASSERT(a_lock_gear_current, !valid_q[14] || lock_gear14_q == lock_gear_now)

  // per-channel state is read and written without forwarding
  for (genvar k = 1; k <= LastValid; k++) begin : g_spacing
    `TG_ASSERT(a_spacing, !(valid_q[0] && valid_q[k] && chan_q[0] == chan_q[k]))
  end
  `TG_ASSERT(a_kay_range, !valid_q[17] || kay_n17_q <= KayW'(6))

  // The filters move a fraction of the way to a bounded input, so each sum
  // fits its state. Each is checked one bit wider.
  for (genvar c = 0; c < NumChan; c++) begin : g_no_wrap
    logic signed [StateW:0] lag_re_sum;
    logic signed [StateW:0] lag_im_sum;
    logic signed [StateW:0] lock_sum;

    assign lag_re_sum = (StateW + 1)'($signed(lag_re_q[c])) + (StateW + 1)'(lag_step_re);
    assign lag_im_sum = (StateW + 1)'($signed(lag_im_q[c])) + (StateW + 1)'(lag_step_im);
    assign lock_sum   = (StateW + 1)'($signed(lock_q[c])) + (StateW + 1)'(lock_step);

    `TG_ASSERT(a_lag_no_wrap,
               !g_chan[c].lag_we || (lag_re_sum[StateW] == lag_re_sum[StateW-1] &&
                                                   lag_im_sum[StateW] == lag_im_sum[StateW-1]))
    `TG_ASSERT(a_lock_no_wrap, !g_chan[c].lock_we || lock_sum[StateW] == lock_sum[StateW-1])
  end

endmodule
