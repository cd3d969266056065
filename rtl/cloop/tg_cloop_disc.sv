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
    input logic        [  ChanW-1:0] chan_i,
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

  // Block ends ignored after a load. The first block holds samples taken
  // before the new word and the second is lagged against it, so both are
  // dropped, and the third sets the normalizer of the fourth.
  localparam logic [SkipW-1:0] SkipBlocks = 2'd3;

  // schedule, cycles after the sample register
  localparam logic [5:0] CycSum = 6'd0;
  localparam logic [5:0] CycLag8 = 6'd1;
  localparam logic [5:0] CycPll = 6'd3;
  localparam logic [5:0] CycLag32 = 6'd4;
  localparam logic [5:0] CycSquare = 6'd5;
  localparam logic [5:0] CycWrite = 6'd6;
  localparam logic [5:0] CycWideN = 6'd6;
  localparam logic [5:0] CycFiltW = 6'd10;
  localparam logic [5:0] CycNarrowN = 6'd9;
  localparam logic [5:0] CycWide = 6'd9;
  localparam logic [5:0] CycFiltN = 6'd10;
  localparam logic [5:0] CycNarrow = 6'd12;
  localparam logic [5:0] CycAbs = 6'd12;
  localparam logic [5:0] CycMag = 6'd13;
  localparam logic [5:0] CycMagMax = 6'd14;
  localparam logic [5:0] CycFloor = 6'd15;
  localparam logic [5:0] CycNorm = 6'd16;
  localparam logic [5:0] CycLockN = 6'd18;
  localparam logic [5:0] CycFreqN = 6'd19;
  localparam logic [5:0] CycAmpN = 6'd20;
  localparam logic [5:0] CycLock = 6'd21;
  localparam logic [5:0] CycFreq = 6'd22;
  localparam logic [5:0] CycAmp = 6'd23;
  localparam logic [5:0] CycFlags = 6'd24;

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic logic signed [ErrW-1:0] sat_err(input logic signed [NormW-1:0] value);
    logic signed [NormW-1:0] hi;
    logic signed [NormW-1:0] lo;
    hi = NormW'((1 << (ErrW - 1)) - 1);
    lo = -NormW'(1 << (ErrW - 1));
    if (value > hi) begin
      return hi[ErrW-1:0];
    end else if (value < lo) begin
      return lo[ErrW-1:0];
    end
    return value[ErrW-1:0];
  endfunction

  function automatic logic signed [MetricW-1:0] sat_metric(input logic signed [NmulW:0] value);
    if (value > (NmulW + 1)'((1 << (MetricW - 1)) - 1)) begin
      return MetricW'((1 << (MetricW - 1)) - 1);
    end else if (value < -(NmulW + 1)'(1 << (MetricW - 1))) begin
      return MetricW'(-(1 << (MetricW - 1)));
    end
    return value[MetricW-1:0];
  endfunction

  // value << 14 >> lead, saturated to ErrW
  function automatic logic signed [ErrW-1:0] scale(input logic signed [StateW-1:0] value,
                                                   input logic [LeadW-1:0] lead);
    logic signed [NormW-1:0] wide;
    wide = NormW'(value) <<< 14;
    return sat_err(wide >>> lead);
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

  // ===========================================================================
  // Per-channel state
  // ===========================================================================

  logic        [NumChan-1:0][BlockW-1:0] block_q;
  logic        [NumChan-1:0][ Sum8W-1:0] sum8_re_q;
  logic        [NumChan-1:0][ Sum8W-1:0] sum8_im_q;
  logic        [NumChan-1:0][Sum32W-1:0] sum32_re_q;
  logic        [NumChan-1:0][Sum32W-1:0] sum32_im_q;
  logic        [NumChan-1:0][ LoopW-1:0] prev8_re_q;
  logic        [NumChan-1:0][ LoopW-1:0] prev8_im_q;
  logic        [NumChan-1:0][ LoopW-1:0] prev32_re_q;
  logic        [NumChan-1:0][ LoopW-1:0] prev32_im_q;
  logic        [NumChan-1:0][StateW-1:0] xw_re_q;
  logic        [NumChan-1:0][StateW-1:0] xw_im_q;
  logic        [NumChan-1:0][StateW-1:0] tw_q;
  logic        [NumChan-1:0][StateW-1:0] xn_re_q;
  logic        [NumChan-1:0][StateW-1:0] xn_im_q;
  logic        [NumChan-1:0][StateW-1:0] tn_q;
  logic        [NumChan-1:0][StateW-1:0] lm_q;
  norm_t       [NumChan-1:0]             nw_q;
  norm_t       [NumChan-1:0]             nn_q;

  // ===========================================================================
  // Block sums and means
  // ===========================================================================

  logic                                  end8_q;
  logic                                  end32_q;
  logic signed [  Sum8W-1:0]             s8_re_q;
  logic signed [  Sum8W-1:0]             s8_im_q;
  logic signed [ Sum32W-1:0]             s32_re_q;
  logic signed [ Sum32W-1:0]             s32_im_q;
  logic signed [  LoopW-1:0]             m8_re;
  logic signed [  LoopW-1:0]             m8_im;
  logic signed [  LoopW-1:0]             m32_re;
  logic signed [  LoopW-1:0]             m32_im;
  logic                                  step;

  assign step   = busy_i;
  assign m8_re  = LoopW'(s8_re_q >>> 3);
  assign m8_im  = LoopW'(s8_im_q >>> 3);
  assign m32_re = LoopW'(s32_re_q >>> 5);
  assign m32_im = LoopW'(s32_im_q >>> 5);

  always_ff @(posedge clk_i) begin
    if (step && cyc_i == CycSum) begin
      s8_re_q  <= $signed(sum8_re_q[chan_i]) + Sum8W'(re_i);
      s8_im_q  <= $signed(sum8_im_q[chan_i]) + Sum8W'(im_i);
      s32_re_q <= $signed(sum32_re_q[chan_i]) + Sum32W'(re_i);
      s32_im_q <= $signed(sum32_im_q[chan_i]) + Sum32W'(im_i);
      end8_q   <= block_q[chan_i][2:0] == 3'd7;
      end32_q  <= block_q[chan_i][4:0] == 5'd31;
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_sum
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        block_q[c]     <= '0;
        sum8_re_q[c]   <= '0;
        sum8_im_q[c]   <= '0;
        sum32_re_q[c]  <= '0;
        sum32_im_q[c]  <= '0;
        prev8_re_q[c]  <= '0;
        prev8_im_q[c]  <= '0;
        prev32_re_q[c] <= '0;
        prev32_im_q[c] <= '0;
      end else if (step && cyc_i == CycWrite && chan_i == ChanW'(c)) begin
        block_q[c] <= block_q[c] + 1'b1;
        if (end8_q) begin
          sum8_re_q[c]  <= '0;
          sum8_im_q[c]  <= '0;
          prev8_re_q[c] <= m8_re;
          prev8_im_q[c] <= m8_im;
        end else begin
          sum8_re_q[c] <= s8_re_q;
          sum8_im_q[c] <= s8_im_q;
        end
        if (end32_q) begin
          sum32_re_q[c]  <= '0;
          sum32_im_q[c]  <= '0;
          prev32_re_q[c] <= m32_re;
          prev32_im_q[c] <= m32_im;
        end else begin
          sum32_re_q[c] <= s32_re_q;
          sum32_im_q[c] <= s32_im_q;
        end
      end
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
      qb_q <= {
        LoopW'(prev8_re_q[chan_i]),
        LoopW'(prev8_im_q[chan_i]),
        LoopW'(prev8_re_q[chan_i]),
        LoopW'(prev8_im_q[chan_i])
      };
    end else if (step && cyc_i == CycLag32) begin
      qa_q <= {m32_re, m32_im, m32_im, m32_re};
      qb_q <= {
        LoopW'(prev32_re_q[chan_i]),
        LoopW'(prev32_im_q[chan_i]),
        LoopW'(prev32_re_q[chan_i]),
        LoopW'(prev32_im_q[chan_i])
      };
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
  logic signed [     3:0][ProdW-1:0] lag8_q;
  logic signed [     3:0][ProdW-1:0] lag32_q;
  logic signed [     3:0][ProdW-1:0] sq_q;
  logic signed [LagW-1:0]            x8_re_q;
  logic signed [LagW-1:0]            x8_im_q;
  logic signed [LagW-1:0]            x32_re_q;
  logic signed [LagW-1:0]            x32_im_q;
  logic signed [LagW-1:0]            t8_q;
  logic signed [LagW-1:0]            t32_q;
  logic signed [LagW-1:0]            d32_q;

  always_ff @(posedge clk_i) begin
    if (step && cyc_i == CycLag8 + 3) begin
      lag8_q <= qp;
    end
    if (step && cyc_i == CycLag32 + 3) begin
      lag32_q <= qp;
    end
    if (step && cyc_i == CycSquare + 3) begin
      sq_q <= qp;
    end
    if (step && cyc_i == CycLag8 + 4) begin
      x8_re_q <= LagW'($signed(lag8_q[3])) + LagW'($signed(lag8_q[2]));
      x8_im_q <= LagW'($signed(lag8_q[1])) - LagW'($signed(lag8_q[0]));
    end
    if (step && cyc_i == CycLag32 + 4) begin
      x32_re_q <= LagW'($signed(lag32_q[3])) + LagW'($signed(lag32_q[2]));
      x32_im_q <= LagW'($signed(lag32_q[1])) - LagW'($signed(lag32_q[0]));
    end
    if (step && cyc_i == CycSquare + 4) begin
      t8_q  <= LagW'($signed(sq_q[3])) + LagW'($signed(sq_q[2]));
      t32_q <= LagW'($signed(sq_q[1])) + LagW'($signed(sq_q[0]));
      d32_q <= LagW'($signed(sq_q[1])) - LagW'($signed(sq_q[0]));
    end
  end

  // ===========================================================================
  // Power and lock filters
  // ===========================================================================

  logic [3:0] narrow_shift;

  assign narrow_shift = (mode_i == LoopPll || mode_i == LoopCostas) ? 4'(PllShift) : 4'(FllShift);

  function automatic logic signed [StateW-1:0] filter(input logic signed [StateW-1:0] state,
                                                      input logic signed [LagW-1:0] sample,
                                                      input logic [3:0] shift);
    logic signed [StateW-1:0] target;
    target = StateW'(sample) <<< StateFracW;
    return state + ((target - state) >>> shift);
  endfunction

  // The filters start as running means after a restart, so the normalizer
  // follows a new carrier within a few blocks instead of one time constant.
  logic [NumChan-1:0][GearW-1:0] gear_w_q;
  logic [NumChan-1:0][GearW-1:0] gear_n_q;
  logic [        3:0]            wide_eff;
  logic [        3:0]            narrow_eff;
  logic [        3:0]            lock_eff;
  logic [NumChan-1:0][GearW-1:0] gear_l_q;
  logic [NumChan-1:0][SkipW-1:0] skip_w_q;
  logic [NumChan-1:0][SkipW-1:0] skip_n_q;
  logic                          fill_w;
  logic                          fill_n;

  assign fill_w = skip_w_q[chan_i] <= 2'd1;
  assign fill_n = skip_n_q[chan_i] <= 2'd1;

  function automatic logic [3:0] gear(input logic [GearW-1:0] count, input logic [3:0] shift);
    logic [3:0] pos;
    pos = '0;
    for (int i = 0; i < GearW; i++) begin
      if (count[i]) begin
        pos = 4'(i + 1);
      end
    end
    return (pos < shift) ? pos : shift;
  endfunction

  assign wide_eff   = gear(gear_w_q[chan_i], 4'(WideShift));
  assign narrow_eff = gear(gear_n_q[chan_i], narrow_shift);
  assign lock_eff   = gear(gear_l_q[chan_i], lock_shift_i);

  for (genvar c = 0; c < NumChan; c++) begin : g_filter
    logic chan_we;

    assign chan_we = chan_i == ChanW'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        xw_re_q[c]  <= '0;
        xw_im_q[c]  <= '0;
        tw_q[c]     <= '0;
        xn_re_q[c]  <= '0;
        xn_im_q[c]  <= '0;
        tn_q[c]     <= '0;
        lm_q[c]     <= '0;
        gear_w_q[c] <= '0;
        gear_n_q[c] <= '0;
        gear_l_q[c] <= '0;
        skip_w_q[c] <= '0;
        skip_n_q[c] <= '0;
      end else if (step && chan_we && restart_i && cyc_i == CycFiltW) begin
        gear_w_q[c] <= '0;
        gear_n_q[c] <= '0;
        gear_l_q[c] <= '0;
        skip_w_q[c] <= SkipBlocks;
        skip_n_q[c] <= SkipBlocks;
      end else if (step && chan_we && lock_start_i && cyc_i == CycFiltW) begin
        gear_l_q[c] <= '0;
      end else begin
        if (step && chan_we && cyc_i == CycFiltW && end8_q) begin
          if (skip_w_q[c] != '0) begin
            skip_w_q[c] <= skip_w_q[c] - 1'b1;
          end
          if (fill_w) begin
            xw_re_q[c] <= filter(xw_re_q[c], x8_re_q, wide_eff);
            xw_im_q[c] <= filter(xw_im_q[c], x8_im_q, wide_eff);
            tw_q[c]    <= filter(tw_q[c], t8_q, wide_eff);
            if (gear_w_q[c] != '1) begin
              gear_w_q[c] <= gear_w_q[c] + 1'b1;
            end
          end
        end
        if (step && chan_we && cyc_i == CycFiltN && end32_q) begin
          if (skip_n_q[c] != '0) begin
            skip_n_q[c] <= skip_n_q[c] - 1'b1;
          end
          if (fill_n) begin
            xn_re_q[c] <= filter(xn_re_q[c], x32_re_q, narrow_eff);
            xn_im_q[c] <= filter(xn_im_q[c], x32_im_q, narrow_eff);
            tn_q[c]    <= filter(tn_q[c], t32_q, narrow_eff);
            lm_q[c]    <= filter(lm_q[c], d32_q, lock_eff);
            if (gear_n_q[c] != '1) begin
              gear_n_q[c] <= gear_n_q[c] + 1'b1;
            end
            if (gear_l_q[c] != '1) begin
              gear_l_q[c] <= gear_l_q[c] + 1'b1;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Signal power, magnitude and normalizers
  // ===========================================================================

  // max(a, 7a/8 + b/2) over the filtered lag product, floored by total power
  logic [StateW-1:0] wa_q;
  logic [StateW-1:0] wb_q;
  logic [StateW-1:0] na_q;
  logic [StateW-1:0] nb_q;
  logic [StateW-1:0] wmag_q;
  logic [StateW-1:0] nmag_q;
  logic [StateW-1:0] wpow_q;
  logic [StateW-1:0] npow_q;
  logic [StateW-1:0] wre_abs;
  logic [StateW-1:0] wim_abs;
  logic [StateW-1:0] nre_abs;
  logic [StateW-1:0] nim_abs;

  assign wre_abs = abs_state(xw_re_q[chan_i]) >> StateFracW;
  assign wim_abs = abs_state(xw_im_q[chan_i]) >> StateFracW;
  assign nre_abs = abs_state(xn_re_q[chan_i]) >> StateFracW;
  assign nim_abs = abs_state(xn_im_q[chan_i]) >> StateFracW;

  always_ff @(posedge clk_i) begin
    if (step && cyc_i == CycAbs) begin
      wa_q <= (wre_abs > wim_abs) ? wre_abs : wim_abs;
      wb_q <= (wre_abs > wim_abs) ? wim_abs : wre_abs;
      na_q <= (nre_abs > nim_abs) ? nre_abs : nim_abs;
      nb_q <= (nre_abs > nim_abs) ? nim_abs : nre_abs;
    end
    if (step && cyc_i == CycMag) begin
      wmag_q <= wa_q - (wa_q >> 3) + (wb_q >> 1);
      nmag_q <= na_q - (na_q >> 3) + (nb_q >> 1);
    end
    if (step && cyc_i == CycMagMax) begin
      wpow_q <= (wmag_q > wa_q) ? wmag_q : wa_q;
      npow_q <= (nmag_q > na_q) ? nmag_q : na_q;
    end
    if (step && cyc_i == CycFloor) begin
      wpow_q <= max3(wpow_q, StateW'($unsigned(tw_q[chan_i]) >> (StateFracW + 4)));
      npow_q <= max3(npow_q, StateW'($unsigned(tn_q[chan_i]) >> (StateFracW + 2)));
    end
  end

  function automatic logic [StateW-1:0] max3(input logic [StateW-1:0] a,
                                             input logic [StateW-1:0] b);
    logic [StateW-1:0] m;
    m = (a > b) ? a : b;
    return (m == '0) ? StateW'(1) : m;
  endfunction

  // leading one and table index
  logic [    LeadW-1:0] wlead;
  logic [    LeadW-1:0] nlead;
  logic [RecipIdxW-1:0] widx;
  logic [RecipIdxW-1:0] nidx;
  logic [   RecipW-1:0] wrecip;
  logic [   RecipW-1:0] nrecip;
  logic [   RecipW-1:0] wrsqrt;
  logic [   RecipW-1:0] nrsqrt;

  assign wlead = lead_one(wpow_q);
  assign nlead = lead_one(npow_q);
  // mantissa bits below the leading one
  function automatic logic [RecipW-1:0] mantissa(input logic [StateW-1:0] value,
                                                 input logic [LeadW-1:0] lead);
    return RecipW'((value << (LeadW'(StateW - 1) - lead)) >> (StateW - RecipW));
  endfunction

  function automatic logic [RecipIdxW-1:0] table_index(input logic [StateW-1:0] value,
                                                       input logic [LeadW-1:0] lead);
    return RecipIdxW'((value << (LeadW'(StateW - 1) - lead)) >> (StateW - 1 - RecipIdxW));
  endfunction

  assign widx = table_index(wpow_q, wlead);
  assign nidx = table_index(npow_q, nlead);

  tg_cloop_recip_rom u_wide_rom (
      .index_i(widx),
      .odd_i  (wlead[0]),
      .recip_o(wrecip),
      .rsqrt_o(wrsqrt)
  );

  tg_cloop_recip_rom u_narrow_rom (
      .index_i(nidx),
      .odd_i  (nlead[0]),
      .recip_o(nrecip),
      .rsqrt_o(nrsqrt)
  );

  for (genvar c = 0; c < NumChan; c++) begin : g_norm
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        nw_q[c] <= '0;
        nn_q[c] <= '0;
      end else if (step && cyc_i == CycNorm && chan_i == ChanW'(c)) begin
        if (end8_q) begin
          nw_q[c] <= '{lead: wlead, recip: wrecip, rsqrt: wrsqrt};
        end
        if (end32_q) begin
          nn_q[c] <= '{lead: nlead, recip: nrecip, rsqrt: nrsqrt};
        end
      end
    end
  end

  // ===========================================================================
  // Normalizing multiplier
  // ===========================================================================

  logic signed [ ErrW-1:0] na_op_q;
  logic signed [ RecipW:0] nb_op_q;
  logic signed [  NmulW:0] np;
  logic        [LeadW-1:0] nlead_now;
  logic        [LeadW-2:0] half_lead;

  assign nlead_now = nn_q[chan_i].lead;
  assign half_lead = nlead_now[LeadW-1:1];

  always_ff @(posedge clk_i) begin
    if (step) begin
      unique case (cyc_i)
        CycSum: begin
          na_op_q <= im_i;
          nb_op_q <= {1'b0, nn_q[chan_i].rsqrt};
        end
        CycWideN: begin
          na_op_q <= scale(StateW'(x8_im_q), nw_q[chan_i].lead);
          nb_op_q <= {1'b0, nw_q[chan_i].recip};
        end
        CycNarrowN: begin
          na_op_q <= scale(StateW'(x32_im_q), nn_q[chan_i].lead);
          nb_op_q <= {1'b0, nn_q[chan_i].recip};
        end
        CycLockN: begin
          na_op_q <= scale($signed(lm_q[chan_i]) >>> StateFracW, nlead_now);
          nb_op_q <= {1'b0, nn_q[chan_i].recip};
        end
        CycFreqN: begin
          na_op_q <= scale($signed(xn_re_q[chan_i]) >>> StateFracW, nlead_now);
          nb_op_q <= {1'b0, nn_q[chan_i].recip};
        end
        CycAmpN: begin
          na_op_q <= ErrW'(mantissa(npow_q, nlead_now));
          nb_op_q <= {1'b0, nn_q[chan_i].rsqrt};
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
      wide_ok_q   <= skip_w_q[chan_i] == '0;
      narrow_ok_q <= skip_n_q[chan_i] == '0;
    end
    if (step && cyc_i == CycPll) begin
      err_pll_o <= sat_err(np_wide >>> (3 + half_lead));
    end
    if (step && cyc_i == CycWide) begin
      err_wide_o <= wide_ok_q ? sat_err(np_wide >>> 17) : '0;
    end
    if (step && cyc_i == CycNarrow) begin
      err_narrow_o <= narrow_ok_q ? sat_err(np_wide >>> 17) : '0;
    end
  end

  assign block_o = block_q[chan_i];
  assign end8_o  = end8_q;
  assign end32_o = end32_q;

  // ===========================================================================
  // Lock detectors, once per 32-tick block
  // ===========================================================================

  logic signed [MetricW-1:0] fmetric_q;
  logic        [        5:0] amp_shift;
  logic        [    NmulW:0] amp_wide;

  assign amp_shift = 6'(32) - 6'(half_lead) - 6'(nlead_now[0]);
  assign amp_wide  = $unsigned(np) >> amp_shift;

  logic                      fill_settled;
  logic                      lock_full;
  logic signed [MetricW-1:0] metric_now;
  logic signed [MetricW-1:0] lock_hold;

  assign fill_settled = skip_n_q[chan_i] == '0;
  assign lock_full    = lock_eff == lock_shift_i;
  assign metric_now   = lock_metric_o[chan_i];

  // a held phase lock is released only below 3/4 of the threshold
  assign lock_hold = phase_lock_o[chan_i] ? lock_thr_i - (lock_thr_i >>> 2) : lock_thr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fmetric_q <= '0;
    end else if (step && end32_q && cyc_i == CycFreq) begin
      fmetric_q <= sat_metric(np >>> 16);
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
      end else if (step && end32_q && chan_i == ChanW'(c)) begin
        unique case (cyc_i)
          CycLock: lock_metric_o[c] <= sat_metric(np >>> 16);
          CycAmp:  amplitude_o[c] <= (amp_wide > 65535) ? 16'hffff : amp_wide[15:0];
          CycFlags: begin
            phase_lock_o[c] <= fill_settled && lock_full && metric_now >= lock_hold;
            freq_lock_o[c] <= fill_settled && fmetric_q >= flock_thr_i;
            phase_var_o[c] <= ($signed(
                lock_metric_o[c]
            ) >= 16'sd16384) ? 16'd0 : 16'((17'sd16384 - 17'($signed(
                lock_metric_o[c]
            ))) >>> 3);
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_known_lock, !$isunknown({freq_lock_o, phase_lock_o}))
  `TG_ASSERT(a_norm_nonzero, !(step && cyc_i == CycNorm) || (wpow_q != '0 && npow_q != '0))

endmodule
