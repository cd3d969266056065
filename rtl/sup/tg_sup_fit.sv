// -----------------------------------------------------------------------------
// tg_sup_fit.sv : least-squares fit of the sideband line hypotheses
// -----------------------------------------------------------------------------

module tg_sup_fit
  import tg_pkg::*;
  import tg_sup_fit_pkg::*;
#(
    parameter int unsigned NumPos = 4 * NumTone + 9,
    parameter int unsigned PowW   = 48
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             setup_i,
    input logic                             start_i,
    input sbt_tone_t                        tone_i,
    input sbt_pair_t                        pair_i,
    input logic      [NumPos-1:0][PowW-1:0] pow_i,

    output logic                    setup_busy_o,
    output logic                    done_o,
    output logic                    false_o,
    output logic        [      7:0] code_o,
    output logic signed [FreqW-1:0] step_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned NumFloor = NumPos - NumLine;
  localparam int unsigned PosW = LinePosW;
  localparam int unsigned MulW = 34;
  localparam int unsigned MulLat = 4;
  localparam int unsigned ValW = 16;  // table values, Q0.16
  localparam int unsigned EW = 24;  // pattern values, Q0.24
  localparam int unsigned XW = 18;  // scaled floor-free powers
  localparam int unsigned CrossW = 48;
  localparam int unsigned EnergyW = 30;
  localparam int unsigned ResW = 40;
  localparam int unsigned CrossShift = 14;
  localparam int unsigned OffW = LineOffW;
  localparam int unsigned MinPos = 3;

  typedef enum logic [4:0] {
    FitIdle     = 5'd0,
    FitPosOuter = 5'd1,
    FitPosInner = 5'd2,
    FitHypOuter = 5'd3,
    FitHypInner = 5'd4,
    FitFloor    = 5'd5,
    FitLead     = 5'd6,
    FitScale    = 5'd7,
    FitEnergy   = 5'd8,
    FitHyp      = 5'd9,
    FitTone     = 5'd10,
    FitShift    = 5'd11,
    FitCross    = 5'd12,
    FitSquare   = 5'd13,
    FitExplain  = 5'd14,
    FitDivide   = 5'd15,
    FitKeep     = 5'd16,
    FitNext     = 5'd17,
    FitDone     = 5'd18,
    FitShared   = 5'd19,
    FitAlike    = 5'd20
  } fit_state_e;

  // ===========================================================================
  // Shared multiplier
  // ===========================================================================

  logic                     issue;
  logic signed [  MulW-1:0] op_a;
  logic signed [  MulW-1:0] op_b;
  logic signed [2*MulW-1:0] mp;
  logic                     mbusy_q;
  logic        [       2:0] mcount_q;
  logic                     mready;

  tg_sup_fit_mul #(
      .MulW(MulW)
  ) u_mul (
      .clk_i (clk_i),
      .op_a_i(op_a),
      .op_b_i(op_b),
      .p_o   (mp)
  );

  assign mready = mbusy_q && mcount_q == '0;

  // ===========================================================================
  // Lines of positions and hypotheses
  // ===========================================================================

  logic [NumTone-1:0] en;

  assign en = tone_i.enable;

  // ===========================================================================
  // Counters and banks
  // ===========================================================================

  fit_state_e                        state_q;
  logic        [   PosW-1:0]         pos_q;
  logic        [ NumPos-1:0]         pos_oh_q;
  logic        [   PosW-1:0]         other_q;
  logic        [   HypW-1:0]         hyp_q;
  logic        [   HypW-1:0]         prior_q;
  logic        [        2:0]         tone_q;
  logic        [NumLine-1:0]         pos_ok_q;
  logic        [ NumHyp-1:0]         kept_q;
  logic        [        4:0]         npos_q;
  logic        [   PowW+1:0]         floor_q;
  logic        [     PowW:0]         xmax_q;
  logic        [        5:0]         lead_q;
  logic        [NumLine-1:0][XW-1:0] x_q;
  logic        [NumLine-1:0][EW-1:0] e_q;
  logic        [NumLine-1:0][EW-1:0] base_e_q;
  logic        [EnergyW-1:0]         base_q;
  logic                              base_valid_q;
  logic        [EnergyW-1:0]         shared_q;
  logic        [ 2*MulW-1:0]         shared_sq_q;
  logic                              alike_step_q;
  logic                              alike_q;
  logic                              first_hyp_q;
  logic        [     EW-1:0]         emax_q;
  logic        [        4:0]         eshift_q;
  logic        [     EW-1:0]         value_q;
  logic        [   ResW-1:0]         energy_q;
  logic signed [ CrossW-1:0]         cross_q;
  logic        [EnergyW-1:0]         pattern_q;
  logic        [   ResW-1:0]         carrier_q;
  logic                              carrier_valid_q;
  logic        [   ResW-1:0]         best_q;
  logic                              have_best_q;
  logic        [        7:0]         best_code_q;
  logic signed [   OffW-1:0]         best_offset_q;
  logic        [   ResW-1:0]         explained;
  logic                              div_done;
  logic                              div_busy;

  line_t                             cur_pos;
  line_t                             cur_hyp;
  line_t                             inner_line;
  logic                              last_pos;
  logic                              last_line;

  assign cur_pos   = pos_line(en, pair_i, pos_q);
  assign cur_hyp   = hyp_line(en, hyp_q);
  assign last_pos  = pos_q == PosW'(NumPos - 1);
  assign last_line = pos_q == PosW'(NumLine - 1);

  // one-hot reads, so that no position register drives the whole bank
  logic [PowW-1:0] pow_pick;
  logic [  XW-1:0] x_pick;
  logic [  EW-1:0] e_pick;
  logic [  EW-1:0] base_pick;
  logic            pos_ok;

  always_comb begin
    pow_pick = '0;
    x_pick = '0;
    e_pick = '0;
    base_pick = '0;
    for (int p = 0; p < NumPos; p++) begin
      pow_pick |= pos_oh_q[p] ? pow_i[p] : '0;
    end
    for (int p = 0; p < NumLine; p++) begin
      x_pick |= pos_oh_q[p] ? x_q[p] : '0;
      e_pick |= pos_oh_q[p] ? e_q[p] : '0;
      base_pick |= pos_oh_q[p] ? base_e_q[p] : '0;
    end
  end

  assign pos_ok = |(pos_oh_q[NumLine-1:0] & pos_ok_q);

  // ===========================================================================
  // Offsets
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  line_t                  outer_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [OffW-1:0] outer_offset;
  logic signed [OffW-1:0] inner_offset;

  assign outer_line = (state_q == FitPosOuter || state_q == FitPosInner) ? cur_pos : cur_hyp;
  assign inner_line = state_q == FitPosInner ? pos_line(
      en, pair_i, other_q
  ) : hyp_line(
      en, prior_q
  );

  tg_sup_fit_step u_step (
      .freq_i    (tone_i.freq),
      .a_tone_i  (outer_line.tone),
      .a_order_i (outer_line.order),
      .b_tone_i  (inner_line.tone),
      .b_order_i (inner_line.order),
      .a_offset_o(outer_offset),
      .b_offset_o(inner_offset)
  );

  // The offsets are registered and compared in the next cycle, while the
  // walk issues the next pair. A result is taken only in the state that
  // issued it, and the one issued in a state's last cycle is dropped.
  localparam logic signed [OffW-1:0] BandWord = OffW'(BandTone);
  localparam logic signed [OffW-1:0] NearWord = OffW'(NearTone);

  logic signed [OffW-1:0] outer_q;
  logic signed [OffW-1:0] inner_q;
  logic signed [OffW-1:0] gap;
  logic                   cmp_valid_q;
  logic                   cmp_self_q;
  logic                   cmp_kept_q;
  logic                   cmp_last_q;
  logic                   near;
  logic                   in_band;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outer_q     <= '0;
      inner_q     <= '0;
      cmp_valid_q <= 1'b0;
      cmp_self_q  <= 1'b0;
      cmp_kept_q  <= 1'b0;
      cmp_last_q  <= 1'b0;
    end else begin
      outer_q <= outer_offset;
      inner_q <= inner_offset;
      cmp_valid_q <= state_q == FitPosInner || state_q == FitHypInner;
      cmp_self_q  <= state_q == FitPosInner ? (other_q == pos_q || !inner_line.valid) :
          prior_q == hyp_q;
      cmp_kept_q <= kept_q[prior_q];
      cmp_last_q <= other_q == PosW'(NumLine - 1);
    end
  end

  assign gap     = outer_q - inner_q;
  assign near    = gap <= NearWord && gap >= -NearWord;
  assign in_band = outer_q <= BandWord && outer_q >= -BandWord;

  // ===========================================================================
  // Floor-free powers
  // ===========================================================================

  logic [PowW:0] magnitude;
  logic [XW-1:0] x_scaled;

  tg_sup_fit_norm #(
      .PowW(PowW),
      .XW  (XW)
  ) u_norm (
      .pow_i      (pow_pick),
      .floor_i    (floor_q),
      .lead_i     (lead_q),
      .magnitude_o(magnitude),
      .x_o        (x_scaled)
  );

  function automatic logic [5:0] leading_one(input logic [63:0] value);
    logic [5:0] pos;
    pos = '0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) begin
        pos = 6'(i);
      end
    end
    return pos;
  endfunction

  // ===========================================================================
  // Pattern values
  // ===========================================================================

  logic [     2:0] order;
  logic [ValW-1:0] bessel;
  logic [  EW-1:0] e_scaled;

  assign order    = order_at(cur_hyp, cur_pos, tone_q);
  assign e_scaled = e_pick << eshift_q;

  // the setup reads the table during the test window, the fit after it
  logic [NumLine-1:0] drop;
  logic [        3:0] setup_order;
  logic [        7:0] setup_index;
  logic [        3:0] rom_order;
  logic [        7:0] rom_index;

  assign rom_order = setup_busy_o ? setup_order : {1'b0, order};
  assign rom_index = setup_busy_o ? setup_index : tone_i.index[tone_q][15:8];

  tg_sup_bessel_rom u_bessel (
      .order_i(rom_order),
      .index_i(rom_index),
      .value_o(bessel)
  );

  // ===========================================================================
  // Positions met by a second line
  // ===========================================================================

  tg_sup_fit_setup u_setup (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (setup_i),
      .tone_i     (tone_i),
      .pair_i     (pair_i),
      .busy_o     (setup_busy_o),
      .drop_o     (drop),
      .rom_order_o(setup_order),
      .rom_index_o(setup_index),
      .rom_value_i(bessel)
  );

  // ===========================================================================
  // Explained energy
  // ===========================================================================

  // (sum x E)^2 / sum E^2, with the cross sum cut to 34 bits before it is
  // squared
  logic signed [MulW-1:0] cross_cut;

  assign cross_cut = MulW'(cross_q >>> CrossShift);

  tg_sup_fit_div #(
      .NumW(2 * MulW),
      .DenW(EnergyW),
      .QuoW(ResW)
  ) u_div (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(state_q == FitExplain && mready),
      .num_i  ($unsigned(mp) << 4),
      .den_i  (pattern_q),
      .busy_o (div_busy),
      .done_o (div_done),
      .quo_o  (explained)
  );

  // 20 D^2 against 19 B_0 B_h
  logic [2*MulW-1:0] mp_mag;
  logic [2*MulW+3:0] shared_scaled;
  logic [2*MulW+3:0] energy_scaled;

  assign mp_mag        = $unsigned(mp);
  assign shared_scaled = {shared_sq_q, 4'b0} + {2'b0, shared_sq_q, 2'b0};
  assign energy_scaled = {mp_mag, 4'b0} + {3'b0, mp_mag, 1'b0} + {4'b0, mp_mag};

  // ===========================================================================
  // Multiplier operands
  // ===========================================================================

  // Operands of the state's product, issued while the multiplier is free.
  // Between issues the last operands are held, so that the product stays
  // valid after its result cycle.
  logic signed [MulW-1:0] op_a_q;
  logic signed [MulW-1:0] op_b_q;

  always_ff @(posedge clk_i) begin
    op_a_q <= op_a;
    op_b_q <= op_b;
  end

  always_comb begin
    issue = 1'b0;
    op_a  = op_a_q;
    op_b  = op_b_q;
    if (!mbusy_q) begin
      unique case (state_q)
        FitEnergy: begin
          if (pos_ok) begin
            issue = 1'b1;
            op_a  = MulW'($signed(x_scaled));
            op_b  = MulW'($signed(x_scaled));
          end
        end
        FitTone: begin
          if (pos_ok && tone_q != 3'(NumTone) && en[tone_q]) begin
            issue = 1'b1;
            op_a  = MulW'(value_q);
            op_b  = MulW'(bessel);
          end
        end
        FitCross: begin
          if (pos_ok) begin
            issue = 1'b1;
            op_a  = MulW'($signed(x_pick));
            op_b  = MulW'(e_scaled);
          end
        end
        FitSquare: begin
          issue = 1'b1;
          op_a  = MulW'(e_scaled);
          op_b  = MulW'(e_scaled);
        end
        FitShared: begin
          issue = 1'b1;
          op_a  = MulW'(base_pick);
          op_b  = MulW'(e_scaled);
        end
        FitAlike: begin
          if (!first_hyp_q && base_valid_q) begin
            issue = 1'b1;
            op_a  = alike_step_q ? MulW'(base_q) : MulW'(shared_q);
            op_b  = alike_step_q ? MulW'(pattern_q) : MulW'(shared_q);
          end
        end
        FitExplain: begin
          if (cross_q > 0) begin
            issue = 1'b1;
            op_a  = cross_cut;
            op_b  = cross_cut;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= FitIdle;
      mbusy_q         <= 1'b0;
      mcount_q        <= '0;
      done_o          <= 1'b0;
      false_o         <= 1'b0;
      code_o          <= '0;
      have_best_q     <= 1'b0;
      carrier_valid_q <= 1'b0;
      base_q          <= '0;
      base_valid_q    <= 1'b0;
      shared_q        <= '0;
      shared_sq_q     <= '0;
      alike_step_q    <= 1'b0;
      alike_q         <= 1'b0;
      first_hyp_q     <= 1'b0;
      pos_q           <= '0;
      pos_oh_q        <= '0;
      hyp_q           <= '0;
      best_code_q     <= '0;
      best_offset_q   <= '0;
      other_q         <= '0;
      prior_q         <= '0;
      tone_q          <= '0;
      pos_ok_q        <= '0;
      kept_q          <= '0;
      npos_q          <= '0;
      floor_q         <= '0;
      xmax_q          <= '0;
      lead_q          <= '0;
      emax_q          <= '0;
      eshift_q        <= '0;
      value_q         <= '0;
      energy_q        <= '0;
      cross_q         <= '0;
      pattern_q       <= '0;
      carrier_q       <= '0;
      best_q          <= '0;
    end else begin
      done_o <= 1'b0;
      if (issue) begin
        mbusy_q  <= 1'b1;
        mcount_q <= 3'(MulLat);
      end else if (mbusy_q && mcount_q != '0) begin
        mcount_q <= mcount_q - 1'b1;
      end
      unique case (state_q)
        FitIdle: begin
          if (start_i) begin
            state_q         <= FitPosOuter;
            pos_q           <= '0;
            pos_oh_q        <= NumPos'(1);
            have_best_q     <= 1'b0;
            carrier_valid_q <= 1'b0;
            base_valid_q    <= 1'b0;
            alike_q         <= 1'b0;
            best_code_q     <= '0;
            best_offset_q   <= '0;
            npos_q          <= '0;
          end
        end

        // position kept when enabled, in band and apart from every other
        FitPosOuter: begin
          other_q <= '0;
          if (cur_pos.valid) begin
            state_q <= FitPosInner;
          end else begin
            pos_ok_q[pos_q] <= 1'b0;
            pos_q           <= pos_q + 1'b1;
            pos_oh_q        <= pos_oh_q << 1;
            if (last_line) begin
              state_q <= FitHypOuter;
              hyp_q   <= '0;
            end
          end
        end

        FitPosInner: begin
          other_q <= other_q + 1'b1;
          if (cmp_valid_q && (!in_band || (!cmp_self_q && near))) begin
            pos_ok_q[pos_q] <= 1'b0;
            state_q         <= last_line ? FitHypOuter : FitPosOuter;
            hyp_q           <= '0;
            pos_q           <= pos_q + 1'b1;
            pos_oh_q        <= pos_oh_q << 1;
          end else if (cmp_valid_q && cmp_last_q) begin
            pos_ok_q[pos_q] <= !(|(pos_oh_q[NumLine-1:0] & drop));
            npos_q          <= npos_q + 5'(!(|(pos_oh_q[NumLine-1:0] & drop)));
            state_q         <= last_line ? FitHypOuter : FitPosOuter;
            hyp_q           <= '0;
            pos_q           <= pos_q + 1'b1;
            pos_oh_q        <= pos_oh_q << 1;
          end
        end

        // hypotheses of one offset merged into the first in code order
        FitHypOuter: begin
          prior_q <= '0;
          if (!cur_hyp.valid) begin
            kept_q[hyp_q] <= 1'b0;
            hyp_q         <= hyp_q + 1'b1;
            if (hyp_q == HypW'(NumHyp - 1)) begin
              state_q  <= FitFloor;
              pos_q    <= '0;
              pos_oh_q <= NumPos'(1);
              floor_q  <= '0;
            end
          end else begin
            state_q <= FitHypInner;
          end
        end

        FitHypInner: begin
          prior_q <= prior_q + 1'b1;
          if (cmp_valid_q && (cmp_self_q || (cmp_kept_q && near))) begin
            kept_q[hyp_q] <= cmp_self_q;
            hyp_q         <= hyp_q + 1'b1;
            state_q       <= FitHypOuter;
            if (hyp_q == HypW'(NumHyp - 1)) begin
              state_q  <= FitFloor;
              pos_q    <= '0;
              pos_oh_q <= NumPos'(1);
              floor_q  <= '0;
            end
          end
        end

        // floor, the mean of the floor positions
        FitFloor: begin
          if (pos_q >= PosW'(NumLine)) begin
            floor_q <= floor_q + (PowW + 2)'(pow_pick);
          end
          pos_q    <= pos_q + 1'b1;
          pos_oh_q <= pos_oh_q << 1;
          if (last_pos) begin
            floor_q  <= (floor_q + (PowW + 2)'(pow_pick)) >> 2;
            state_q  <= npos_q < 5'(MinPos) ? FitDone : FitLead;
            pos_q    <= '0;
            pos_oh_q <= NumPos'(1);
            xmax_q   <= '0;
          end
        end

        FitLead: begin
          if (pos_ok) begin
            xmax_q <= xmax_q | magnitude;
          end
          pos_q    <= pos_q + 1'b1;
          pos_oh_q <= pos_oh_q << 1;
          if (last_line) begin
            state_q  <= FitScale;
            pos_q    <= '0;
            pos_oh_q <= NumPos'(1);
          end
        end

        FitScale: begin
          lead_q   <= leading_one(64'(xmax_q));
          state_q  <= FitEnergy;
          energy_q <= '0;
        end

        // scaled powers stored, and their energy X
        FitEnergy: begin
          if (!pos_ok) begin
            pos_q    <= pos_q + 1'b1;
            pos_oh_q <= pos_oh_q << 1;
            if (last_line) begin
              state_q <= FitHyp;
              hyp_q   <= '0;
            end
          end else if (mready) begin
            mbusy_q  <= 1'b0;
            energy_q <= energy_q + ResW'(mp);
            pos_q    <= pos_q + 1'b1;
            pos_oh_q <= pos_oh_q << 1;
            if (last_line) begin
              state_q <= FitHyp;
              hyp_q   <= '0;
            end
          end
        end

        FitHyp: begin
          first_hyp_q <= hyp_q == '0;
          pos_q    <= '0;
          pos_oh_q <= NumPos'(1);
          tone_q   <= '0;
          value_q  <= EW'((1 << EW) - 1);
          emax_q   <= '0;
          state_q  <= kept_q[hyp_q] ? FitTone : FitNext;
        end

        // pattern value per position, product of J^2 over the enabled tones
        FitTone: begin
          if (!pos_ok) begin
            pos_q    <= pos_q + 1'b1;
            pos_oh_q <= pos_oh_q << 1;
            if (last_line) begin
              state_q <= FitShift;
            end
          end else if (tone_q == 3'(NumTone)) begin
            emax_q   <= emax_q | value_q;
            value_q  <= EW'((1 << EW) - 1);
            tone_q   <= '0;
            pos_q    <= pos_q + 1'b1;
            pos_oh_q <= pos_oh_q << 1;
            if (last_line) begin
              state_q <= FitShift;
            end
          end else if (!en[tone_q]) begin
            tone_q <= tone_q + 1'b1;
          end else if (mready) begin
            mbusy_q <= 1'b0;
            value_q <= EW'(mp >> ValW);
            tone_q  <= tone_q + 1'b1;
          end
        end

        // the pattern scaled so that its largest value has its top bit set
        FitShift: begin
          eshift_q  <= 5'(EW - 1) - 5'(leading_one(64'(emax_q)));
          pos_q     <= '0;
          pos_oh_q  <= NumPos'(1);
          cross_q   <= '0;
          pattern_q <= '0;
          shared_q  <= '0;
          state_q   <= emax_q == '0 ? FitNext : FitCross;
        end

        FitCross: begin
          if (!pos_ok) begin
            pos_q    <= pos_q + 1'b1;
            pos_oh_q <= pos_oh_q << 1;
            if (last_line) begin
              state_q      <= FitAlike;
              alike_step_q <= 1'b0;
            end
          end else if (mready) begin
            mbusy_q <= 1'b0;
            cross_q <= cross_q + CrossW'(mp);
            state_q <= FitSquare;
          end
        end

        FitSquare: begin
          if (mready) begin
            mbusy_q   <= 1'b0;
            pattern_q <= pattern_q + EnergyW'(mp >> EW);
            if (!first_hyp_q && base_valid_q) begin
              state_q <= FitShared;
            end else begin
              pos_q        <= pos_q + 1'b1;
              pos_oh_q     <= pos_oh_q << 1;
              state_q      <= last_line ? FitAlike : FitCross;
              alike_step_q <= 1'b0;
            end
          end
        end

        // the carrier pattern against this one, D = sum (E_0 E_h >> 24)
        FitShared: begin
          if (mready) begin
            mbusy_q      <= 1'b0;
            shared_q     <= shared_q + EnergyW'(mp >> EW);
            pos_q        <= pos_q + 1'b1;
            pos_oh_q     <= pos_oh_q << 1;
            state_q      <= last_line ? FitAlike : FitCross;
            alike_step_q <= 1'b0;
          end
        end

        // alike when 20 D^2 > 19 B_0 B_h, a pattern within 5 % of the carrier's
        FitAlike: begin
          if (first_hyp_q) begin
            base_q       <= pattern_q;
            base_valid_q <= 1'b1;
            state_q      <= FitExplain;
          end else if (!base_valid_q) begin
            state_q <= FitExplain;
          end else if (mready) begin
            mbusy_q      <= 1'b0;
            alike_step_q <= 1'b1;
            if (!alike_step_q) begin
              shared_sq_q <= mp_mag;
            end else begin
              alike_q <= alike_q || shared_scaled > energy_scaled;
              state_q <= FitExplain;
            end
          end
        end

        // a hypothesis whose cross sum is not positive has no residual
        FitExplain: begin
          if (cross_q <= 0) begin
            state_q <= FitNext;
          end else if (mready) begin
            mbusy_q <= 1'b0;
            state_q <= FitDivide;
          end
        end

        FitDivide: begin
          if (div_done) begin
            state_q <= FitKeep;
          end
        end

        // the least residual is the largest explained energy
        FitKeep: begin
          state_q <= FitNext;
          if (hyp_q == '0) begin
            carrier_q       <= explained;
            carrier_valid_q <= 1'b1;
          end else if (!have_best_q || explained > best_q) begin
            have_best_q   <= 1'b1;
            best_q        <= explained;
            best_code_q   <= hyp_code(hyp_q);
            best_offset_q <= outer_offset;
          end
        end

        FitNext: begin
          hyp_q   <= hyp_q + 1'b1;
          state_q <= hyp_q == HypW'(NumHyp - 1) ? FitDone : FitHyp;
        end

        // false when R* <= R_0 / 2, that is X + S_0 <= 2 S*
        FitDone: begin
          state_q <= FitIdle;
          done_o <= 1'b1;
          false_o <= npos_q >= 5'(MinPos) && have_best_q && !alike_q &&
                     (!carrier_valid_q || {1'b0, energy_q} + {1'b0, carrier_q} <= {best_q, 1'b0});
          code_o <= best_code_q;
        end

        default: state_q <= FitIdle;
      endcase
    end
  end

  // banks written at the one-hot position
  for (genvar p = 0; p < NumLine; p++) begin : g_bank
    always_ff @(posedge clk_i) begin
      if (pos_oh_q[p]) begin
        if (state_q == FitEnergy) begin
          x_q[p] <= pos_ok ? x_scaled : '0;
        end
        if (state_q == FitTone) begin
          if (!pos_ok) begin
            e_q[p] <= '0;
          end else if (tone_q == 3'(NumTone)) begin
            e_q[p] <= value_q;
          end
        end
        if (state_q == FitSquare && first_hyp_q) begin
          base_e_q[p] <= e_scaled;
        end
      end
    end
  end

  assign step_o = FreqW'(-best_offset_q) <<< 13;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_no_restart, !(start_i && state_q != FitIdle))
  `TG_ASSERT(a_setup_before_fit, !((start_i || state_q != FitIdle) && setup_busy_o))
  `TG_ASSERT(a_setup_after_fit, !(setup_i && state_q != FitIdle))
  `TG_ASSERT(a_divide_in_turn, !div_busy || state_q == FitDivide)
  `TG_ASSERT_INIT(a_four_floors, NumFloor == 4)
  `TG_ASSERT_ONEHOT0(a_position_onehot, pos_oh_q)
  `TG_ASSERT(a_position_matches, state_q == FitIdle || pos_oh_q[pos_q])
  `TG_ASSERT_KNOWN(a_state_known, state_q)

endmodule
