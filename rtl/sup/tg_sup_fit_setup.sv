// -----------------------------------------------------------------------------
// tg_sup_fit_setup.sv : positions met by a second line
// -----------------------------------------------------------------------------

module tg_sup_fit_setup
  import tg_pkg::*;
  import tg_sup_fit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      start_i,
    input sbt_tone_t tone_i,
    input sbt_pair_t pair_i,

    output logic               busy_o,
    output logic [NumLine-1:0] drop_o,

    // shared line power table
    output logic [ 3:0] rom_order_o,
    output logic [ 7:0] rom_index_o,
    input  logic [15:0] rom_value_i
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned RelMax = 8;
  localparam int unsigned RelW = 4;
  localparam int unsigned OrderMax = 8;
  localparam int unsigned OrdW = 5;
  localparam int unsigned SetW = 17;  // line powers, Q0.17
  localparam int unsigned MulW = 18;
  localparam int unsigned SumW = ToneFreqW + 5;
  localparam int unsigned PosW = LinePosW;
  localparam logic [SetW-1:0] PowOne = SetW'((1 << SetW) - 1);
  localparam logic [MulW-1:0] Move = MulW'(1311);  // 0.02, Q0.16
  localparam logic signed [SumW-1:0] NearWord = SumW'(NearTone);

  typedef logic signed [OrdW-1:0] ord_t;
  typedef ord_t [NumTone-1:0] vec_t;

  // a relation a e_j + b e_k between the lines of two tones
  typedef struct packed {
    logic [ToneW-1:0] first;
    logic [ToneW-1:0] second;
    ord_t             a;
    ord_t             b;
  } rel_t;

  typedef enum logic [3:0] {
    SetIdle      = 4'd0,
    SetPair      = 4'd1,
    SetRel       = 4'd2,
    SetRelFlush  = 4'd3,
    SetHyp       = 4'd4,
    SetScale     = 4'd5,
    SetLimit     = 4'd6,
    SetDropPos   = 4'd7,
    SetOther     = 4'd8,
    SetTest      = 4'd9,
    SetTestOwn   = 4'd10,
    SetTestCheck = 4'd11,
    SetPower     = 4'd12,
    SetNextHyp   = 4'd13,
    SetDone      = 4'd14,
    SetBand      = 4'd15
  } set_state_e;

  typedef enum logic [1:0] {
    PowAddr = 2'd0,
    PowRead = 2'd1,
    PowMul  = 2'd2,
    PowWait = 2'd3
  } pow_step_e;

  // ===========================================================================
  // Line vectors
  // ===========================================================================

  // the valid flag is read by the walk, not here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vec_t vec_of(input line_t line);
    vec_t vec;
    for (int t = 0; t < NumTone; t++) begin
      vec[t] = '0;
      for (int i = 0; i < 2; i++) begin
        if (line.tone[i] == ToneW'(t)) vec[t] = vec[t] + OrdW'($signed(line.order[i]));
      end
    end
    return vec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic vec_t vec_add(input vec_t a, input vec_t b);
    vec_t sum;
    for (int t = 0; t < NumTone; t++) sum[t] = a[t] + b[t];
    return sum;
  endfunction

  function automatic vec_t rel_vec(input rel_t rel, input logic minus);
    vec_t vec;
    for (int t = 0; t < NumTone; t++) begin
      vec[t] = '0;
      if (rel.first == ToneW'(t)) vec[t] = minus ? -rel.a : rel.a;
      if (rel.second == ToneW'(t)) vec[t] = minus ? -rel.b : rel.b;
    end
    return vec;
  endfunction

  function automatic logic [OrdW-1:0] magnitude(input ord_t value);
    return value < 0 ? OrdW'(-value) : OrdW'(value);
  endfunction

  function automatic logic beyond(input vec_t vec);
    logic result;
    result = 1'b0;
    for (int t = 0; t < NumTone; t++) result |= magnitude(vec[t]) > OrdW'(OrderMax);
    return result;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic [NumTone-1:0] en;

  assign en = tone_i.enable;

  set_state_e                state_q;
  set_state_e                ret_q;
  pow_step_e                 pstep_q;
  logic                      pow_active;

  // relation walk
  logic        [  ToneW-1:0] rj_q;
  logic        [  ToneW-1:0] rk_q;
  ord_t                      ra_q;
  ord_t                      rb_q;
  logic signed [   SumW-1:0] fa_q;
  logic signed [   SumW-1:0] fb_q;
  logic signed [   SumW-1:0] sum_q;
  rel_t                      sum_tag_q;
  logic                      sum_valid_q;
  rel_t        [ RelMax-1:0] rel_q;
  logic        [   RelW-1:0] rel_count_q;
  logic                      overflow_q;

  // hypothesis and position walk
  logic        [   HypW-1:0] hyp_q;
  logic        [   PosW-1:0] pos_q;
  logic        [   RelW-1:0] rel_idx_q;
  logic                      minus_q;
  vec_t                      hvec_q;
  vec_t                      lvec_q;
  vec_t                      pvec_q;
  logic        [   SetW-1:0] scale_q;
  logic        [   SetW-1:0] limit_q;
  logic        [   SetW-1:0] own_q;
  logic        [   SetW-1:0] other_q;
  logic        [ 2*SetW+1:0] moved_q;
  logic        [NumLine-1:0] drop_q;

  // line power
  logic        [  ToneW-1:0] ptone_q;
  logic        [   SetW-1:0] power_q;
  logic        [        3:0] rom_order_q;
  logic        [        7:0] rom_index_q;
  logic        [       15:0] rom_q;

  line_t                     hline;
  line_t                     pline;
  rel_t                      rel_pick;
  vec_t                      other_vec;

  assign hline = hyp_line(en, hyp_q);
  assign pline = pos_line(en, pair_i, pos_q);
  assign rel_pick = rel_q[rel_idx_q[2:0]];
  assign other_vec = vec_add(lvec_q, rel_vec(rel_pick, minus_q));

  // Band of every position, one per cycle through a four-stage pipeline
  // ahead of the walk. The offset is kept out of the walk's own cycles,
  // because decode, offset and compare in one cycle would not meet the clock.
  localparam int unsigned OffW = LineOffW;
  localparam logic signed [OffW-1:0] BandWord = OffW'(BandTone);

  logic                                band_walk_q;
  logic        [        2:0]           band_v_q;
  logic        [        2:0][PosW-1:0] band_pos_q;
  // the valid flag of the registered line is not used
  /* verilator lint_off UNUSEDSIGNAL */
  line_t                               band_line_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [        1:0][OffW-1:0] band_term_q;
  logic signed [   OffW-1:0]           band_sum_q;
  logic        [NumLine-1:0]           band_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_v_q    <= '0;
      band_pos_q  <= '0;
      band_line_q <= '0;
      band_term_q <= '0;
      band_sum_q  <= '0;
      band_q      <= '0;
    end else begin
      band_v_q      <= {band_v_q[1:0], band_walk_q};
      band_pos_q[0] <= pos_q;
      band_pos_q[1] <= band_pos_q[0];
      band_pos_q[2] <= band_pos_q[1];
      band_line_q   <= pline;
      for (int i = 0; i < 2; i++) begin
        band_term_q[i] <= line_term(tone_i.freq[band_line_q.tone[i]], band_line_q.order[i]);
      end
      band_sum_q <= band_term_q[0] + band_term_q[1];
      if (band_v_q[2]) begin
        band_q[band_pos_q[2]] <= band_sum_q <= BandWord && band_sum_q >= -BandWord;
      end
    end
  end

  // ===========================================================================
  // Multiplier
  // ===========================================================================

  logic signed [  MulW-1:0] op_a_q;
  logic signed [  MulW-1:0] op_b_q;
  logic signed [2*MulW-1:0] product;
  logic        [       2:0] mv_q;
  logic                     issue;
  logic                     ready;
  logic                     wait_q;

  tg_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Stages(2)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  (op_a_q),
      .b_i  (op_b_q),
      .p_o  (product)
  );

  assign ready = mv_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mv_q <= '0;
    end else begin
      mv_q <= {mv_q[1:0], issue};
    end
  end

  // ===========================================================================
  // Table read
  // ===========================================================================

  assign rom_order_o = rom_order_q;
  assign rom_index_o = rom_index_q;

  always_ff @(posedge clk_i) begin
    rom_q <= rom_value_i;
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic [ToneFreqW-1:0] freq_j;
  logic [ToneFreqW-1:0] freq_k;
  logic                 pair_on;
  logic                 last_pair;
  logic                 last_pos;
  logic                 last_rel;

  assign freq_j = tone_i.freq[rj_q];
  assign freq_k = tone_i.freq[rk_q];
  assign pair_on = en[rj_q] && en[rk_q];
  assign last_pair = rj_q == ToneW'(NumTone - 2) && rk_q == ToneW'(NumTone - 1);
  assign last_pos = pos_q == PosW'(NumLine - 1);
  assign last_rel = minus_q && rel_idx_q == rel_count_q - 1'b1;
  assign pow_active = state_q == SetPower;
  // a product is taken three cycles after its operands are written
  assign issue = (pow_active && pstep_q == PowMul) ||
      (!wait_q && (state_q == SetLimit || state_q == SetTestOwn || state_q == SetTestCheck));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= SetIdle;
      ret_q       <= SetIdle;
      pstep_q     <= PowAddr;
      rj_q        <= '0;
      rk_q        <= '0;
      ra_q        <= '0;
      rb_q        <= '0;
      fa_q        <= '0;
      fb_q        <= '0;
      sum_q       <= '0;
      sum_tag_q   <= '0;
      sum_valid_q <= 1'b0;
      rel_q       <= '0;
      rel_count_q <= '0;
      overflow_q  <= 1'b0;
      hyp_q       <= '0;
      pos_q       <= '0;
      rel_idx_q   <= '0;
      minus_q     <= 1'b0;
      hvec_q      <= '0;
      lvec_q      <= '0;
      pvec_q      <= '0;
      scale_q     <= '0;
      limit_q     <= '0;
      own_q       <= '0;
      other_q     <= '0;
      moved_q     <= '0;
      drop_q      <= '0;
      ptone_q     <= '0;
      power_q     <= '0;
      rom_order_q <= '0;
      rom_index_q <= '0;
      op_a_q      <= '0;
      op_b_q      <= '0;
      wait_q      <= 1'b0;
      band_walk_q <= 1'b0;
    end else begin
      // relation sums, compared one cycle after they are formed
      sum_q       <= fa_q + fb_q;
      sum_tag_q   <= '{first: rj_q, second: rk_q, a: ra_q, b: rb_q};
      sum_valid_q <= state_q == SetRel;
      if (sum_valid_q && sum_q >= -NearWord && sum_q <= NearWord) begin
        if (rel_count_q == RelW'(RelMax)) begin
          overflow_q <= 1'b1;
        end else begin
          rel_q[rel_count_q[2:0]] <= sum_tag_q;
          rel_count_q             <= rel_count_q + 1'b1;
        end
      end

      unique case (state_q)
        SetIdle: begin
          if (start_i) begin
            state_q     <= SetPair;
            rj_q        <= '0;
            rk_q        <= ToneW'(1);
            rel_count_q <= '0;
            overflow_q  <= 1'b0;
            drop_q      <= '0;
          end
        end

        // relations of every enabled pair, b from -8 to 8 without 0
        SetPair: begin
          ra_q <= OrdW'(1);
          rb_q <= -OrdW'(OrderMax);
          fa_q <= SumW'(freq_j);
          fb_q <= -(SumW'(freq_k) <<< 3);
          if (pair_on) begin
            state_q <= SetRel;
          end else if (last_pair) begin
            state_q <= SetRelFlush;
          end else if (rk_q == ToneW'(NumTone - 1)) begin
            rj_q <= rj_q + 1'b1;
            rk_q <= rj_q + 2'd2;
          end else begin
            rk_q <= rk_q + 1'b1;
          end
        end

        SetRel: begin
          if (rb_q == -OrdW'(1)) begin
            rb_q <= OrdW'(1);
            fb_q <= fb_q + (SumW'(freq_k) <<< 1);
          end else if (rb_q != OrdW'(OrderMax)) begin
            rb_q <= rb_q + 1'b1;
            fb_q <= fb_q + SumW'(freq_k);
          end else if (ra_q != OrdW'(OrderMax)) begin
            ra_q <= ra_q + 1'b1;
            fa_q <= fa_q + SumW'(freq_j);
            rb_q <= -OrdW'(OrderMax);
            fb_q <= -(SumW'(freq_k) <<< 3);
          end else if (last_pair) begin
            state_q <= SetRelFlush;
          end else begin
            state_q <= SetPair;
            if (rk_q == ToneW'(NumTone - 1)) begin
              rj_q <= rj_q + 1'b1;
              rk_q <= rj_q + 2'd2;
            end else begin
              rk_q <= rk_q + 1'b1;
            end
          end
        end

        // the last sum is compared in this cycle
        SetRelFlush: begin
          if (!sum_valid_q) begin
            hyp_q       <= '0;
            pos_q       <= '0;
            band_walk_q <= rel_count_q != '0 && !overflow_q;
            state_q     <= (rel_count_q == '0 || overflow_q) ? SetDone : SetBand;
          end
        end

        // positions in band, the last result three cycles after the walk
        SetBand: begin
          if (band_walk_q) begin
            pos_q <= pos_q + 1'b1;
            if (last_pos) band_walk_q <= 1'b0;
          end else if (band_v_q == '0) begin
            state_q <= SetHyp;
          end
        end

        // largest pattern value of each hypothesis over its positions
        SetHyp: begin
          pos_q   <= '0;
          scale_q <= '0;
          hvec_q  <= vec_of(hline);
          state_q <= hline.valid ? SetScale : SetNextHyp;
        end

        SetScale: begin
          if (ret_q == SetScale) begin
            ret_q <= SetIdle;
            if (power_q > scale_q) scale_q <= power_q;
            pos_q <= pos_q + 1'b1;
            if (last_pos) state_q <= SetLimit;
          end else if (pline.valid) begin
            pvec_q  <= vec_add(hvec_q, vec_of(pline));
            ret_q   <= SetScale;
            state_q <= SetPower;
            pstep_q <= PowAddr;
            ptone_q <= '0;
            power_q <= PowOne;
          end else begin
            pos_q <= pos_q + 1'b1;
            if (last_pos) state_q <= SetLimit;
          end
        end

        // 2 % of the largest value
        SetLimit: begin
          if (!wait_q) begin
            op_a_q <= MulW'(scale_q);
            op_b_q <= Move;
            wait_q <= 1'b1;
          end else if (ready) begin
            wait_q  <= 1'b0;
            limit_q <= SetW'(product >> 16);
            pos_q   <= '0;
            state_q <= SetDropPos;
          end
        end

        // positions in band and not yet left out, each against every
        // relation line of either sign
        SetDropPos: begin
          if (ret_q == SetDropPos) begin
            ret_q     <= SetIdle;
            own_q     <= power_q;
            rel_idx_q <= '0;
            minus_q   <= 1'b0;
            state_q   <= SetOther;
          end else if (pline.valid && band_q[pos_q] && !drop_q[pos_q]) begin
            lvec_q  <= vec_add(hvec_q, vec_of(pline));
            pvec_q  <= vec_add(hvec_q, vec_of(pline));
            ret_q   <= SetDropPos;
            state_q <= SetPower;
            pstep_q <= PowAddr;
            ptone_q <= '0;
            power_q <= PowOne;
          end else begin
            pos_q <= pos_q + 1'b1;
            if (last_pos) state_q <= SetNextHyp;
          end
        end

        SetOther: begin
          if (beyond(other_vec)) begin
            minus_q   <= !minus_q;
            rel_idx_q <= rel_idx_q + RelW'(minus_q);
            if (last_rel) begin
              pos_q   <= pos_q + 1'b1;
              state_q <= last_pos ? SetNextHyp : SetDropPos;
            end
          end else begin
            pvec_q  <= other_vec;
            ret_q   <= SetTest;
            state_q <= SetPower;
            pstep_q <= PowAddr;
            ptone_q <= '0;
            power_q <= PowOne;
          end
        end

        // e^2 + 2 a e >= limit, as 4 a^2 e^2 >= (limit - e^2)^2 below the limit
        SetTest: begin
          ret_q   <= SetIdle;
          other_q <= power_q;
          if (power_q != '0 && power_q >= limit_q) begin
            drop_q[pos_q] <= 1'b1;
            pos_q         <= pos_q + 1'b1;
            state_q       <= last_pos ? SetNextHyp : SetDropPos;
          end else if (power_q == '0) begin
            minus_q   <= !minus_q;
            rel_idx_q <= rel_idx_q + RelW'(minus_q);
            if (last_rel) begin
              pos_q   <= pos_q + 1'b1;
              state_q <= last_pos ? SetNextHyp : SetDropPos;
            end else begin
              state_q <= SetOther;
            end
          end else begin
            state_q <= SetTestOwn;
          end
        end

        SetTestOwn: begin
          if (!wait_q) begin
            op_a_q <= MulW'(own_q);
            op_b_q <= MulW'(other_q);
            wait_q <= 1'b1;
          end else if (ready) begin
            wait_q  <= 1'b0;
            moved_q <= (2 * SetW + 2)'(product) << 2;
            state_q <= SetTestCheck;
          end
        end

        SetTestCheck: begin
          if (!wait_q) begin
            op_a_q <= MulW'(limit_q - other_q);
            op_b_q <= MulW'(limit_q - other_q);
            wait_q <= 1'b1;
          end else if (ready) begin
            wait_q <= 1'b0;
            if (moved_q >= (2 * SetW + 2)'(product)) begin
              drop_q[pos_q] <= 1'b1;
              pos_q         <= pos_q + 1'b1;
              state_q       <= last_pos ? SetNextHyp : SetDropPos;
            end else begin
              minus_q   <= !minus_q;
              rel_idx_q <= rel_idx_q + RelW'(minus_q);
              if (last_rel) begin
                pos_q   <= pos_q + 1'b1;
                state_q <= last_pos ? SetNextHyp : SetDropPos;
              end else begin
                state_q <= SetOther;
              end
            end
          end
        end

        // power of the line pvec, the table values of the enabled tones
        // multiplied in tone order
        SetPower: begin
          unique case (pstep_q)
            PowAddr: begin
              if (ptone_q == ToneW'(NumTone)) begin
                state_q <= ret_q;
              end else if (!en[ptone_q]) begin
                ptone_q <= ptone_q + 1'b1;
              end else if (magnitude(pvec_q[ptone_q]) > OrdW'(OrderMax)) begin
                power_q <= '0;
                state_q <= ret_q;
              end else begin
                rom_order_q <= 4'(magnitude(pvec_q[ptone_q]));
                rom_index_q <= tone_i.index[ptone_q][15:8];
                pstep_q     <= PowRead;
              end
            end
            PowRead: pstep_q <= PowMul;
            PowMul: begin
              op_a_q  <= MulW'(power_q);
              op_b_q  <= MulW'(rom_q);
              pstep_q <= PowWait;
            end
            default: begin
              if (ready) begin
                power_q <= SetW'(product >> 16);
                ptone_q <= ptone_q + 1'b1;
                pstep_q <= PowAddr;
              end
            end
          endcase
        end

        SetNextHyp: begin
          hyp_q   <= hyp_q + 1'b1;
          state_q <= hyp_q == HypW'(NumHyp - 1) ? SetDone : SetHyp;
        end

        SetDone: begin
          state_q <= SetIdle;
          if (overflow_q) drop_q <= '1;
        end

        default: state_q <= SetIdle;
      endcase
    end
  end

  assign busy_o = state_q != SetIdle;
  assign drop_o = drop_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_no_restart, !(start_i && state_q != SetIdle))
  `TG_ASSERT(a_relations_held, rel_count_q <= RelW'(RelMax))
  `TG_ASSERT(a_product_in_turn, !(issue && (mv_q != '0)))
  `TG_ASSERT_KNOWN(a_state_known, state_q)
  `TG_ASSERT_INIT(a_tone_count, NumTone <= 8)

endmodule
