// -----------------------------------------------------------------------------
// tg_cloop_sym.sv : symbol-rate discriminators and lock indicators
// -----------------------------------------------------------------------------

module tg_cloop_sym
  import tg_pkg::*;
  import tg_cloop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sym_iq_t                                  sym_i,
    input demod_status_t [NumChan-1:0]              demod_i,
    input mod_e          [NumChan-1:0]              mod_i,
    input loop_mode_e    [NumChan-1:0]              mode_i,
    input logic          [NumChan-1:0][MetricW-1:0] lock_thr_i,
    input logic          [NumChan-1:0][MetricW-1:0] flock_thr_i,

    input logic [NumChan-1:0] restart_i,
    input logic [NumChan-1:0] lock_start_i,

    output sym_contrib_t contrib_o,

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
  localparam int unsigned ArmW = 16;  // |X| in Q1.15
  localparam int unsigned ArmFloorLead = 11;  // floor 1/16
  localparam int unsigned StateW = 28;  // filter states, Q8.19
  localparam int unsigned StateShift = 10;  // Q8.9 input to state
  localparam int unsigned LagShift = 8;  // lag filter, symbols 2^8
  localparam int unsigned LockShift = 9;  // lock filter, symbols 2^9
  localparam int unsigned FillW = 10;
  localparam int unsigned KayW = 3;
  localparam int unsigned KaySumW = 28;
  localparam int unsigned WeightW = 7;
  localparam int unsigned Depth = 20;  // symbol register to contribution
  localparam int unsigned LastValid = Depth - 2;
  localparam int unsigned LastMod = Depth - 3;

  // Kay weights for N = 8, scaled to sum to 128
  localparam logic [6:0][WeightW-1:0] KayWeight = {7'd11, 7'd18, 7'd23, 7'd24, 7'd23, 7'd18, 7'd11};

  // gains Q5.12
  localparam logic [UnitW-1:0] GainOne = UnitW'(4096);

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic logic signed [UnitW-1:0] sat_unit(input logic signed [63:0] value);
    if (value > 64'sd131071) begin
      return UnitW'(131071);
    end else if (value < -64'sd131072) begin
      return UnitW'(-131072);
    end
    return value[UnitW-1:0];
  endfunction

  function automatic logic [3:0] lead16(input logic [15:0] value);
    logic [3:0] pos;
    pos = '0;
    for (int i = 0; i < 16; i++) begin
      if (value[i]) begin
        pos = 4'(i);
      end
    end
    return pos;
  endfunction

  // running mean after a restart, then shift
  function automatic logic [3:0] gear(input logic [FillW-1:0] count, input logic [3:0] shift);
    logic [3:0] pos;
    pos = '0;
    for (int i = 0; i < FillW; i++) begin
      if (count[i]) begin
        pos = 4'(i + 1);
      end
    end
    return (pos < shift) ? pos : shift;
  endfunction

  function automatic logic [StateW-1:0] abs_state(input logic signed [StateW-1:0] value);
    return value[StateW-1] ? StateW'(-value) : StateW'(value);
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
    z_re13_q <= z_re12_q;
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
  // Arm normalizer and frequency metric
  // ===========================================================================

  // |X| from max(a, 7a/8 + b/2), floored at 1/16. In BPSK and QPSK it reads
  // one, in UQPSK the squared arm factor r^2.
  logic [StateW-1:0] arm_re;
  logic [StateW-1:0] arm_im;
  logic [StateW-1:0] arm_a1_q;
  logic [StateW-1:0] arm_b1_q;
  logic [StateW-1:0] arm_mag2_q;
  logic [  ArmW-1:0] arm3_q;
  logic [       3:0] arm_lead;
  logic [       3:0] arm_lead4_q;
  logic [RecipW-1:0] arm_recip;
  logic [RecipW-1:0] arm_rsqrt;
  logic [RecipW-1:0] arm_recip4_q;
  logic [RecipW-1:0] arm_rsqrt4_q;
  logic [ UnitW-1:0] gain_recip5_q;
  logic [ UnitW-1:0] gain_rsqrt5_q;
  logic [       3:0] arm_k;
  logic [       3:0] arm_h;

  assign arm_re = abs_state($signed(lag_re_q[chan_q[0]]));
  assign arm_im = abs_state($signed(lag_im_q[chan_q[0]]));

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

  // Re(X) / |X|, about cos(P dtheta)
  logic signed [    UnitW-1:0] freq_a5_q;
  logic signed [2*UnitW+1-1:0] freq_prod;

  always_ff @(posedge clk_i) begin
    freq_a5_q <= sat_unit(64'($signed(lag_re_q[chan_q[4]])) >>> 3);
  end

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

  logic signed [   Depth:10][UnitW-1:0] costas_d_q;
  logic signed [   Depth:10][UnitW-1:0] wide_d_q;
  logic        [    Depth:6][UnitW-1:0] recip_d_q;
  logic        [    Depth:6][UnitW-1:0] rsqrt_d_q;
  logic signed [MetricW-1:0]            fmetric8_q;
  logic signed [MetricW-1:0]            fmetric_d_q[Depth:9];
  logic signed [  UnitW-1:0]            value18_q;
  logic        [  UnitW-1:0]            gain18_q;
  logic                                 use18_q;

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
    // Q6.28 to Q1.14
    fmetric8_q     <= MetricW'((freq_prod >>> 14) > 32767 ? 32767 :
                               (freq_prod >>> 14) < -32768 ? -32768 : (freq_prod >>> 14));
    fmetric_d_q[9] <= fmetric8_q;
    for (int s = 10; s <= Depth; s++) begin
      fmetric_d_q[s] <= fmetric_d_q[s-1];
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
  logic        [       3:0] lag_gear;
  logic        [       3:0] lock_gear;

  assign lag_gear    = gear(lag_fill_q[chan_q[16]], 4'(LagShift));
  assign lock_gear   = gear(lock_fill_q[chan_q[14]], 4'(LockShift));
  assign lag_step_re = StateW'(lag_diff_re16_q >>> lag_gear);
  assign lag_step_im = StateW'(lag_diff_im16_q >>> lag_gear);
  assign lock_step   = StateW'(lock_diff14_q >>> lock_gear);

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
  // Lock indicators
  // ===========================================================================

  // lock filter Q8.19 to Q1.14, saturated
  logic signed [MetricW-1:0] metric16;
  logic signed [       31:0] lock_wide;
  logic signed [MetricW-1:0] lock_hold;
  logic signed [MetricW-1:0] lock_thr;
  logic        [       15:0] var_full;

  assign lock_wide = 32'($signed(lock_q[chan_q[16]]) >>> 5);
  assign metric16  = (lock_wide > 32'sd32767) ? 16'sd32767 :
      (lock_wide < -32'sd32768) ? -16'sd32768 : lock_wide[MetricW-1:0];
  assign lock_thr = $signed(lock_thr_i[chan_q[16]]);
  assign lock_hold = phase_lock_o[chan_q[16]] ? lock_thr - (lock_thr >>> 2) : lock_thr;
  assign var_full = (metric16 >= 16'sd16384) ? 16'd0 : 16'(17'sd16384 - 17'(metric16));

  for (genvar c = 0; c < NumChan; c++) begin : g_flag
    logic flag_we;
    logic lock_full;
    logic lag_full;

    // filters at full length
    assign flag_we   = valid_q[16] && chan_q[16] == ChanW'(c);
    assign lock_full = lock_fill_q[c] >= FillW'(2 ** (LockShift - 1));
    assign lag_full  = lag_fill_q[c] >= FillW'(2 ** (LagShift - 1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_metric_o[c] <= '0;
        phase_lock_o[c]  <= 1'b0;
        freq_lock_o[c]   <= 1'b0;
        phase_var_o[c]   <= '0;
      end else if (restart_i[c]) begin
        phase_lock_o[c] <= 1'b0;
        freq_lock_o[c]  <= 1'b0;
      end else if (lock_start_i[c]) begin
        phase_lock_o[c] <= 1'b0;
      end else if (flag_we) begin
        lock_metric_o[c] <= metric16;
        phase_lock_o[c]  <= lock_full && metric16 >= lock_hold;
        freq_lock_o[c]   <= lag_full && fmetric_d_q[16] >= $signed(flock_thr_i[c]);
        // (1 - m) / 2 in BPSK and UQPSK, (1 - m) / 8 in QPSK, Q4.12
        phase_var_o[c]   <= (mod_q[16] == ModQpsk) ? var_full >> 5 : var_full >> 3;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(a_contrib_known, contrib_o.valid)

  // per-channel state is read and written without forwarding
  for (genvar k = 1; k <= LastValid; k++) begin : g_spacing
    `TG_ASSERT(a_spacing, !(valid_q[0] && valid_q[k] && chan_q[0] == chan_q[k]))
  end
  `TG_ASSERT(a_kay_range, !valid_q[17] || kay_n17_q <= KayW'(6))
  `TG_ASSERT(a_arm_floor, arm3_q >= ArmW'(2 ** ArmFloorLead) || $isunknown(arm3_q))

endmodule
