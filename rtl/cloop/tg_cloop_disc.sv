// -----------------------------------------------------------------------------
// tg_cloop_disc.sv : loop discriminators, power normalizers and lock detectors
// -----------------------------------------------------------------------------

module tg_cloop_disc
  import tg_pkg::*;
  import tg_cloop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                      busy_i,
    input logic        [        5:0] cyc_i,
    input logic        [NumChan-1:0] sel_i,
    input logic signed [  LoopW-1:0] re_i,
    input logic signed [  LoopW-1:0] im_i,
    input loop_mode_e                mode_i,
    input logic                      restart_i,
    input logic                      lock_start_i,
    input logic        [        3:0] lock_shift_i,
    input logic signed [MetricW-1:0] lock_thr_i,
    input logic signed [MetricW-1:0] flock_thr_i,

    output logic        [BlockW-1:0] block_o,
    output logic signed [  ErrW-1:0] err_pll_o,
    output logic signed [  ErrW-1:0] err_wide_o,
    output logic signed [  ErrW-1:0] err_narrow_o,
    output logic                     end8_o,
    output logic                     end32_o,

    output logic [NumChan-1:0]              freq_lock_o,
    output logic [NumChan-1:0]              phase_lock_o,
    output logic [NumChan-1:0][MetricW-1:0] lock_metric_o,
    output logic [NumChan-1:0][       15:0] phase_var_o,
    output logic [NumChan-1:0][       15:0] amplitude_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned StateW = 48;  // filter state, 8 fraction bits
  localparam int unsigned StateFracW = 8;
  localparam int unsigned WideShift = 5;
  localparam int unsigned FllShift = 4;
  localparam int unsigned PllShift = 8;
  localparam int unsigned NormW = 56;
  localparam int unsigned NmulW = ErrW + RecipW;
  localparam int unsigned GearW = 8;
  localparam int unsigned SkipW = 2;

  // Scale the FLL lag products by 2^12 only, so the multiplier operand holds
  // 32 times the leading power of two and the output can reach 16 rad. At
  // 2^14 it clipped at 4 to 8 rad, which cut the noise tails of a weak
  // carrier and lowered the wide FLL gain. The metrics, limited to 2, keep 2^14.
  localparam int unsigned ErrUp = 12;
  localparam int unsigned MetricUp = 14;

  // Block ends ignored after a load. The first block holds samples taken
  // before the new word and the second is lagged against it, so both are
  // dropped, and the third sets the normalizer of the fourth.
  localparam logic [SkipW-1:0] SkipBlocks = 2'd3;

  // schedule, cycles after the sample register
  localparam logic [5:0] CycLoad = 6'd0;
  localparam logic [5:0] CycSum = 6'd1;
  localparam logic [5:0] CycLag8 = 6'd2;
  localparam logic [5:0] CycLag32 = 6'd3;
  localparam logic [5:0] CycSquare = 6'd4;
  localparam logic [5:0] CycPll = 6'd4;
  localparam logic [5:0] CycLag8Sum = 6'd5;
  localparam logic [5:0] CycLag32Sum = 6'd6;
  localparam logic [5:0] CycWideN = 6'd6;
  localparam logic [5:0] CycPower = 6'd7;
  localparam logic [5:0] CycEff = 6'd7;
  localparam logic [5:0] CycDiff = 6'd8;
  localparam logic [5:0] CycStep = 6'd9;
  localparam logic [5:0] CycNarrowN = 6'd9;
  localparam logic [5:0] CycWide = 6'd9;
  localparam logic [5:0] CycFilt = 6'd10;
  localparam logic [5:0] CycAbs = 6'd11;
  localparam logic [5:0] CycOrder = 6'd12;
  localparam logic [5:0] CycNarrow = 6'd12;
  localparam logic [5:0] CycMagPart = 6'd13;
  localparam logic [5:0] CycMag = 6'd14;
  localparam logic [5:0] CycMagMax = 6'd15;
  localparam logic [5:0] CycFloor = 6'd16;
  localparam logic [5:0] CycLead = 6'd17;
  localparam logic [5:0] CycNorm = 6'd18;
  localparam logic [5:0] CycLockN = 6'd18;
  localparam logic [5:0] CycFreqN = 6'd19;
  localparam logic [5:0] CycAmpN = 6'd20;
  localparam logic [5:0] CycLock = 6'd21;
  localparam logic [5:0] CycFreq = 6'd22;
  localparam logic [5:0] CycAmp = 6'd23;
  localparam logic [5:0] CycFlags = 6'd24;
  localparam logic [5:0] CycStore = 6'd25;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // value << up >> lead, saturated to ErrW
  function automatic logic signed [ErrW-1:0] scale(
      input logic signed [StateW-1:0] value, input logic [LeadW-1:0] lead, input int unsigned up);
    logic signed [NormW-1:0] wide;
    wide = NormW'(value) <<< up;
    return sat_err(64'(wide) >>> lead);
  endfunction

  function automatic logic [StateW-1:0] abs_state(input logic signed [StateW-1:0] value);
    return value[StateW-1] ? StateW'(-value) : StateW'(value);
  endfunction

  function automatic logic [LeadW-1:0] lead_one(input logic [StateW-1:0] value);
    logic [LeadW-1:0] pos;
    pos = '0;
    for (int i = 0; i < StateW; i++) begin
      if (value[i]) begin
        pos = LeadW'(i);
      end
    end
    return pos;
  endfunction

  function automatic logic [StateW-1:0] max3(input logic [StateW-1:0] a,
                                             input logic [StateW-1:0] b);
    logic [StateW-1:0] m;
    m = (a > b) ? a : b;
    return (m == '0) ? StateW'(1) : m;
  endfunction

  // mantissa bits below the leading one
  function automatic logic [RecipW-1:0] mantissa(input logic [StateW-1:0] value,
                                                 input logic [LeadW-1:0] lead);
    return RecipW'((value << (LeadW'(StateW - 1) - lead)) >> (StateW - RecipW));
  endfunction

  function automatic logic [RecipIdxW-1:0] table_index(input logic [StateW-1:0] value,
                                                       input logic [LeadW-1:0] lead);
    return RecipIdxW'((value << (LeadW'(StateW - 1) - lead)) >> (StateW - 1 - RecipIdxW));
  endfunction

  // ===========================================================================
  // Per-channel state
  // ===========================================================================

  typedef struct packed {
    logic [BlockW-1:0] block;
    logic [Sum8W-1:0]  sum8_re;
    logic [Sum8W-1:0]  sum8_im;
    logic [Sum32W-1:0] sum32_re;
    logic [Sum32W-1:0] sum32_im;
    logic [LoopW-1:0]  prev8_re;
    logic [LoopW-1:0]  prev8_im;
    logic [LoopW-1:0]  prev32_re;
    logic [LoopW-1:0]  prev32_im;
    logic [StateW-1:0] xw_re;
    logic [StateW-1:0] xw_im;
    logic [StateW-1:0] tw;
    logic [StateW-1:0] xn_re;
    logic [StateW-1:0] xn_im;
    logic [StateW-1:0] tn;
    logic [StateW-1:0] lm;
    logic [GearW-1:0]  gear_w;
    logic [GearW-1:0]  gear_n;
    logic [GearW-1:0]  gear_l;
    logic [SkipW-1:0]  skip_w;
    logic [SkipW-1:0]  skip_n;
    norm_t             nw;
    norm_t             nn;
  } disc_state_t;

  disc_state_t head;
  disc_state_t work_q;
  disc_state_t store;
  logic        step;

  assign step = busy_i;

  // ===========================================================================
  // Working copy of the channel
  // ===========================================================================

  // The channel's state is read once at the start of its update and written
  // back after the flags, so every step below works on registers.
  logic                     end8;
  logic                     end32;
  logic                     fill_w;
  logic                     fill_n;
  logic signed [StateW-1:0] filt_new[7];
  logic        [ LeadW-1:0] wlead_q;
  logic        [ LeadW-1:0] nlead_q;
  logic        [RecipW-1:0] wrecip;
  logic        [RecipW-1:0] nrecip;
  logic        [RecipW-1:0] wrsqrt;
  logic        [RecipW-1:0] nrsqrt;

  assign end8   = work_q.block[2:0] == 3'd7;
  assign end32  = work_q.block[4:0] == 5'd31;
  assign fill_w = work_q.skip_w <= 2'd1;
  assign fill_n = work_q.skip_n <= 2'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= '0;
    end else if (step && cyc_i == CycLoad) begin
      work_q <= head;
    end else if (step && cyc_i == CycFilt) begin
      if (restart_i) begin
        work_q.gear_w <= '0;
        work_q.gear_n <= '0;
        work_q.gear_l <= '0;
        work_q.skip_w <= SkipBlocks;
        work_q.skip_n <= SkipBlocks;
      end else if (lock_start_i) begin
        work_q.gear_l <= '0;
      end else begin
        if (end8) begin
          if (work_q.skip_w != '0) begin
            work_q.skip_w <= work_q.skip_w - 1'b1;
          end
          if (fill_w) begin
            work_q.xw_re <= filt_new[0];
            work_q.xw_im <= filt_new[1];
            work_q.tw    <= filt_new[2];
            if (work_q.gear_w != '1) begin
              work_q.gear_w <= work_q.gear_w + 1'b1;
            end
          end
        end
        if (end32) begin
          if (work_q.skip_n != '0) begin
            work_q.skip_n <= work_q.skip_n - 1'b1;
          end
          if (fill_n) begin
            work_q.xn_re <= filt_new[3];
            work_q.xn_im <= filt_new[4];
            work_q.tn    <= filt_new[5];
            work_q.lm    <= filt_new[6];
            if (work_q.gear_n != '1) begin
              work_q.gear_n <= work_q.gear_n + 1'b1;
            end
            if (work_q.gear_l != '1) begin
              work_q.gear_l <= work_q.gear_l + 1'b1;
            end
          end
        end
      end
    end else if (step && cyc_i == CycNorm) begin
      if (end8) begin
        work_q.nw <= '{lead: wlead_q, recip: wrecip, rsqrt: wrsqrt};
      end
      if (end32) begin
        work_q.nn <= '{lead: nlead_q, recip: nrecip, rsqrt: nrsqrt};
      end
    end
  end

  // ===========================================================================
  // Block sums and means
  // ===========================================================================

  logic signed [ Sum8W-1:0] s8_re_q;
  logic signed [ Sum8W-1:0] s8_im_q;
  logic signed [Sum32W-1:0] s32_re_q;
  logic signed [Sum32W-1:0] s32_im_q;
  logic signed [ LoopW-1:0] m8_re;
  logic signed [ LoopW-1:0] m8_im;
  logic signed [ LoopW-1:0] m32_re;
  logic signed [ LoopW-1:0] m32_im;

  assign m8_re  = LoopW'(s8_re_q >>> 3);
  assign m8_im  = LoopW'(s8_im_q >>> 3);
  assign m32_re = LoopW'(s32_re_q >>> 5);
  assign m32_im = LoopW'(s32_im_q >>> 5);

  always_ff @(posedge clk_i) begin
    if (step && cyc_i == CycSum) begin
      s8_re_q  <= $signed(work_q.sum8_re) + Sum8W'(re_i);
      s8_im_q  <= $signed(work_q.sum8_im) + Sum8W'(im_i);
      s32_re_q <= $signed(work_q.sum32_re) + Sum32W'(re_i);
      s32_im_q <= $signed(work_q.sum32_im) + Sum32W'(im_i);
    end
  end

  // ===========================================================================
  // Complex multiplier bank
  // ===========================================================================

  logic signed [3:0][LoopW-1:0] qa_q;
  logic signed [3:0][LoopW-1:0] qb_q;
  logic signed [3:0][ProdW-1:0] qp;

  always_ff @(posedge clk_i) begin
    if (step && cyc_i == CycLag8) begin
      qa_q <= {m8_re, m8_im, m8_im, m8_re};
      qb_q <= {work_q.prev8_re, work_q.prev8_im, work_q.prev8_re, work_q.prev8_im};
    end else if (step && cyc_i == CycLag32) begin
      qa_q <= {m32_re, m32_im, m32_im, m32_re};
      qb_q <= {work_q.prev32_re, work_q.prev32_im, work_q.prev32_re, work_q.prev32_im};
    end else if (step && cyc_i == CycSquare) begin
      qa_q <= {m8_re, m8_im, m32_re, m32_im};
      qb_q <= {m8_re, m8_im, m32_re, m32_im};
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_qmul
    tg_mul #(
        .AW    (LoopW),
        .BW    (LoopW),
        .Stages(2)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  (qa_q[i]),
        .b_i  (qb_q[i]),
        .p_o  (qp[i])
    );
  end

  // lag products X = M(k) conj(M(k-1)), and block powers
  logic signed [LagW-1:0] x8_re_q;
  logic signed [LagW-1:0] x8_im_q;
  logic signed [LagW-1:0] x32_re_q;
  logic signed [LagW-1:0] x32_im_q;
  logic signed [LagW-1:0] t8_q;
  logic signed [LagW-1:0] t32_q;
  logic signed [LagW-1:0] d32_q;

  always_ff @(posedge clk_i) begin
    if (step && cyc_i == CycLag8Sum) begin
      x8_re_q <= LagW'($signed(qp[3])) + LagW'($signed(qp[2]));
      x8_im_q <= LagW'($signed(qp[1])) - LagW'($signed(qp[0]));
    end
    if (step && cyc_i == CycLag32Sum) begin
      x32_re_q <= LagW'($signed(qp[3])) + LagW'($signed(qp[2]));
      x32_im_q <= LagW'($signed(qp[1])) - LagW'($signed(qp[0]));
    end
    if (step && cyc_i == CycPower) begin
      t8_q  <= LagW'($signed(qp[3])) + LagW'($signed(qp[2]));
      t32_q <= LagW'($signed(qp[1])) + LagW'($signed(qp[0]));
      d32_q <= LagW'($signed(qp[1])) - LagW'($signed(qp[0]));
    end
  end

  // ===========================================================================
  // Power and lock filters
  // ===========================================================================

  // x += (X - x) 2^-s over three stages: difference, shift, sum
  logic        [       3:0] narrow_shift;
  logic        [       3:0] wide_eff_q;
  logic        [       3:0] narrow_eff_q;
  logic        [       3:0] lock_eff_q;
  logic        [       3:0] lock_eff_new;
  logic                     lock_full_q;
  logic signed [StateW-1:0] filt_state   [7];
  logic signed [  LagW-1:0] filt_sample  [7];
  logic signed [StateW-1:0] filt_diff_q  [7];
  logic signed [StateW-1:0] filt_step_q  [7];
  logic        [       3:0] filt_eff     [7];

  assign narrow_shift = (mode_i == LoopPll || mode_i == LoopCostas) ? 4'(PllShift) : 4'(FllShift);

  assign filt_state[0]  = work_q.xw_re;
  assign filt_state[1]  = work_q.xw_im;
  assign filt_state[2]  = work_q.tw;
  assign filt_state[3]  = work_q.xn_re;
  assign filt_state[4]  = work_q.xn_im;
  assign filt_state[5]  = work_q.tn;
  assign filt_state[6]  = work_q.lm;
  assign filt_sample[0] = x8_re_q;
  assign filt_sample[1] = x8_im_q;
  assign filt_sample[2] = t8_q;
  assign filt_sample[3] = x32_re_q;
  assign filt_sample[4] = x32_im_q;
  assign filt_sample[5] = t32_q;
  assign filt_sample[6] = d32_q;
  assign filt_eff[0]    = wide_eff_q;
  assign filt_eff[1]    = wide_eff_q;
  assign filt_eff[2]    = wide_eff_q;
  assign filt_eff[3]    = narrow_eff_q;
  assign filt_eff[4]    = narrow_eff_q;
  assign filt_eff[5]    = narrow_eff_q;
  assign filt_eff[6]    = lock_eff_q;

  always_ff @(posedge clk_i) begin
    if (step && cyc_i == CycEff) begin
      wide_eff_q   <= gear(GearCountW'(work_q.gear_w), 4'(WideShift));
      narrow_eff_q <= gear(GearCountW'(work_q.gear_n), narrow_shift);
      lock_eff_q   <= gear(GearCountW'(work_q.gear_l), lock_shift_i);
    end
    for (int k = 0; k < 7; k++) begin
      if (step && cyc_i == CycDiff) begin
        filt_diff_q[k] <= (StateW'(filt_sample[k]) <<< StateFracW) - filt_state[k];
      end
      if (step && cyc_i == CycStep) begin
        filt_step_q[k] <= filt_diff_q[k] >>> filt_eff[k];
      end
    end
    if (step && cyc_i == CycAbs) begin
      lock_full_q <= lock_eff_new == lock_shift_i;
    end
  end

  for (genvar k = 0; k < 7; k++) begin : g_filt
    assign filt_new[k] = filt_state[k] + filt_step_q[k];
  end

  // taken after the filter step, as the flags need it
  assign lock_eff_new = gear(GearCountW'(work_q.gear_l), lock_shift_i);

  // ===========================================================================
  // Signal power, magnitude and normalizers
  // ===========================================================================

  // max(a, 7a/8 + b/2) over the filtered lag product, floored by total power
  logic [StateW-1:0] wre_abs_q;
  logic [StateW-1:0] wim_abs_q;
  logic [StateW-1:0] nre_abs_q;
  logic [StateW-1:0] nim_abs_q;
  logic [StateW-1:0] wa_q;
  logic [StateW-1:0] wb_q;
  logic [StateW-1:0] na_q;
  logic [StateW-1:0] nb_q;
  logic [StateW-1:0] wpart_q;
  logic [StateW-1:0] npart_q;
  logic [StateW-1:0] wmag_q;
  logic [StateW-1:0] nmag_q;
  logic [StateW-1:0] wpow_q;
  logic [StateW-1:0] npow_q;

  always_ff @(posedge clk_i) begin
    if (step && cyc_i == CycAbs) begin
      wre_abs_q <= abs_state(work_q.xw_re) >> StateFracW;
      wim_abs_q <= abs_state(work_q.xw_im) >> StateFracW;
      nre_abs_q <= abs_state(work_q.xn_re) >> StateFracW;
      nim_abs_q <= abs_state(work_q.xn_im) >> StateFracW;
    end
    if (step && cyc_i == CycOrder) begin
      wa_q <= (wre_abs_q > wim_abs_q) ? wre_abs_q : wim_abs_q;
      wb_q <= (wre_abs_q > wim_abs_q) ? wim_abs_q : wre_abs_q;
      na_q <= (nre_abs_q > nim_abs_q) ? nre_abs_q : nim_abs_q;
      nb_q <= (nre_abs_q > nim_abs_q) ? nim_abs_q : nre_abs_q;
    end
    if (step && cyc_i == CycMagPart) begin
      wpart_q <= wa_q - (wa_q >> 3);
      npart_q <= na_q - (na_q >> 3);
      wb_q    <= wb_q >> 1;
      nb_q    <= nb_q >> 1;
    end
    if (step && cyc_i == CycMag) begin
      wmag_q <= wpart_q + wb_q;
      nmag_q <= npart_q + nb_q;
    end
    if (step && cyc_i == CycMagMax) begin
      wpow_q <= (wmag_q > wa_q) ? wmag_q : wa_q;
      npow_q <= (nmag_q > na_q) ? nmag_q : na_q;
    end
    if (step && cyc_i == CycFloor) begin
      wpow_q <= max3(wpow_q, StateW'($unsigned(work_q.tw) >> (StateFracW + 4)));
      npow_q <= max3(npow_q, StateW'($unsigned(work_q.tn) >> (StateFracW + 2)));
    end
    if (step && cyc_i == CycLead) begin
      wlead_q <= lead_one(wpow_q);
      nlead_q <= lead_one(npow_q);
    end
  end

  tg_cloop_recip_rom u_wide_rom (
      .index_i(table_index(wpow_q, wlead_q)),
      .odd_i  (wlead_q[0]),
      .recip_o(wrecip),
      .rsqrt_o(wrsqrt)
  );

  tg_cloop_recip_rom u_narrow_rom (
      .index_i(table_index(npow_q, nlead_q)),
      .odd_i  (nlead_q[0]),
      .recip_o(nrecip),
      .rsqrt_o(nrsqrt)
  );

  // ===========================================================================
  // Normalizing multiplier
  // ===========================================================================

  // The lock and frequency metrics of a 32-tick block end take the narrow
  // normalizer of the same block end, so its table output is passed on in the
  // cycle it is stored.
  logic signed [  ErrW-1:0] na_op_q;
  logic signed [  RecipW:0] nb_op_q;
  logic signed [   NmulW:0] np;
  logic        [ LeadW-1:0] lead_norm;
  logic        [RecipW-1:0] recip_norm;
  logic        [ LeadW-2:0] half_lead;

  assign lead_norm  = end32 ? nlead_q : work_q.nn.lead;
  assign recip_norm = end32 ? nrecip : work_q.nn.recip;
  assign half_lead  = work_q.nn.lead[LeadW-1:1];

  always_ff @(posedge clk_i) begin
    if (step) begin
      unique case (cyc_i)
        CycSum: begin
          na_op_q <= im_i;
          nb_op_q <= {1'b0, work_q.nn.rsqrt};
        end
        CycWideN: begin
          na_op_q <= scale(StateW'(x8_im_q), work_q.nw.lead, ErrUp);
          nb_op_q <= {1'b0, work_q.nw.recip};
        end
        CycNarrowN: begin
          na_op_q <= scale(StateW'(x32_im_q), work_q.nn.lead, ErrUp);
          nb_op_q <= {1'b0, work_q.nn.recip};
        end
        CycLockN: begin
          na_op_q <= scale($signed(work_q.lm) >>> StateFracW, lead_norm, MetricUp);
          nb_op_q <= {1'b0, recip_norm};
        end
        CycFreqN: begin
          na_op_q <= scale($signed(work_q.xn_re) >>> StateFracW, work_q.nn.lead, MetricUp);
          nb_op_q <= {1'b0, work_q.nn.recip};
        end
        CycAmpN: begin
          na_op_q <= ErrW'(mantissa(npow_q, work_q.nn.lead));
          nb_op_q <= {1'b0, work_q.nn.rsqrt};
        end
        default: begin
          na_op_q <= na_op_q;
          nb_op_q <= nb_op_q;
        end
      endcase
    end
  end

  tg_mul #(
      .AW    (ErrW),
      .BW    (RecipW + 1),
      .Stages(2)
  ) u_norm_mul (
      .clk_i(clk_i),
      .a_i  (na_op_q),
      .b_i  (nb_op_q),
      .p_o  (np)
  );

  // ===========================================================================
  // Discriminator outputs
  // ===========================================================================

  logic signed [NormW-1:0] np_wide;
  logic                    wide_ok_q;
  logic                    narrow_ok_q;

  assign np_wide = NormW'(np);

  // a block end is used once its lag product and normalizer are both clean
  always_ff @(posedge clk_i) begin
    if (step && cyc_i == CycSum) begin
      wide_ok_q   <= work_q.skip_w == '0;
      narrow_ok_q <= work_q.skip_n == '0;
    end
    if (step && cyc_i == CycPll) begin
      err_pll_o <= sat_err(64'(np_wide) >>> (3 + half_lead));
    end
    if (step && cyc_i == CycWide) begin
      err_wide_o <= wide_ok_q ? sat_err(64'(np_wide) >>> (ErrUp + 3)) : '0;
    end
    if (step && cyc_i == CycNarrow) begin
      err_narrow_o <= narrow_ok_q ? sat_err(64'(np_wide) >>> (ErrUp + 3)) : '0;
    end
  end

  assign block_o = work_q.block;
  assign end8_o  = end8;
  assign end32_o = end32;

  // ===========================================================================
  // Lock detectors, once per 32-tick block
  // ===========================================================================

  logic signed [MetricW-1:0] fmetric_q;
  logic signed [MetricW-1:0] metric_q;
  logic signed [MetricW-1:0] lock_hold_q;
  logic                      phase_lock_now;
  logic        [        5:0] amp_shift;
  logic        [    NmulW:0] amp_wide;
  logic                      fill_settled;

  // after the store at CycNorm the lead is that of the new normalizer
  assign amp_shift      = 6'(32) - 6'(work_q.nn.lead[LeadW-1:1]) - 6'(work_q.nn.lead[0]);
  assign amp_wide       = $unsigned(np) >> amp_shift;
  assign fill_settled   = work_q.skip_n == '0;
  assign phase_lock_now = |(phase_lock_o & sel_i);

  // a held phase lock is released only below 3/4 of the threshold
  always_ff @(posedge clk_i) begin
    if (step && cyc_i == CycSum) begin
      lock_hold_q <= phase_lock_now ? lock_thr_i - (lock_thr_i >>> 2) : lock_thr_i;
    end
    if (step && cyc_i == CycLock) begin
      metric_q <= sat_metric(64'(np) >>> 16);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fmetric_q <= '0;
    end else if (step && end32 && cyc_i == CycFreq) begin
      fmetric_q <= sat_metric(64'(np) >>> 16);
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_lock
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_metric_o[c] <= '0;
        amplitude_o[c]   <= '0;
        phase_var_o[c]   <= '0;
        freq_lock_o[c]   <= '0;
        phase_lock_o[c]  <= '0;
      end else if (step && end32 && sel_i[c]) begin
        unique case (cyc_i)
          CycLock: lock_metric_o[c] <= sat_metric(64'(np) >>> 16);
          CycAmp:  amplitude_o[c] <= (amp_wide > 65535) ? 16'hffff : amp_wide[15:0];
          CycFlags: begin
            phase_lock_o[c] <= fill_settled && lock_full_q && metric_q >= lock_hold_q;
            freq_lock_o[c] <= fill_settled && fmetric_q >= flock_thr_i;
            phase_var_o[c] <= (metric_q >= 16'sd16384) ? 16'd0 :
                16'((17'sd16384 - 17'(metric_q)) >>> 3);
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // State write-back
  // ===========================================================================

  always_comb begin
    store           = work_q;
    store.block     = work_q.block + 1'b1;
    store.sum8_re   = end8 ? '0 : s8_re_q;
    store.sum8_im   = end8 ? '0 : s8_im_q;
    store.prev8_re  = end8 ? m8_re : work_q.prev8_re;
    store.prev8_im  = end8 ? m8_im : work_q.prev8_im;
    store.sum32_re  = end32 ? '0 : s32_re_q;
    store.sum32_im  = end32 ? '0 : s32_im_q;
    store.prev32_re = end32 ? m32_re : work_q.prev32_re;
    store.prev32_im = end32 ? m32_im : work_q.prev32_im;
  end

  // The bank shifts at CycStore, so the stored state goes to the tail and
  // the next channel comes to the head.
  tg_cloop_bank #(
      .Width($bits(disc_state_t)),
      .Depth(NumChan)
  ) u_bank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(step && cyc_i == CycStore - 1'b1),
      .tail_i   (store),
      .head_o   (head)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_known_lock, !$isunknown({freq_lock_o, phase_lock_o}))
  `TG_ASSERT(a_norm_nonzero, !(step && cyc_i == CycLead) || (wpow_q != '0 && npow_q != '0))
  `TG_ASSERT_STABLE(a_sel_stable, step && cyc_i != CycLoad && cyc_i <= CycStore, sel_i)
  `TG_ASSERT(a_sel_onehot, !step || $onehot(sel_i))

endmodule
