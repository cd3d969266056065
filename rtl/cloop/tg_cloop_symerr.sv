// -----------------------------------------------------------------------------
// tg_cloop_symerr.sv : symbol-rate error per loop update
// -----------------------------------------------------------------------------

module tg_cloop_symerr
  import tg_pkg::*;
  import tg_cloop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sym_contrib_t                              contrib_i,
    input demod_status_t [NumChan-1:0]               demod_i,
    input mod_e          [NumChan-1:0]               mod_i,
    input logic          [NumChan-1:0][SymRateW-1:0] sym_rate_i,
    input logic          [NumChan-1:0][SymRateW-1:0] line_rate_i,
    input logic          [NumChan-1:0]               restart_i,

    input logic                          busy_i,
    input logic       [5:0]              cyc_i,
    input logic       [2:0][NumChan-1:0] sel_i,
    input loop_mode_e                    mode_i,
    input logic                          change_i,
    input logic                          end8_i,
    input logic                          end32_i,

    output logic signed [   ErrW-1:0]       err_o,
    output logic        [NumChan-1:0][15:0] amplitude_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned SumW = ErrW + 6;
  localparam int unsigned CountW = 5;
  localparam int unsigned OpW = 18;
  localparam int unsigned MulW = 2 * OpW;
  localparam int unsigned RateOpW = 17;  // symbol rate word bits 28:12
  localparam int unsigned EnergyShift = 12;
  localparam int unsigned LineLead = 19;  // leading one of the word at 1 ksym/s
  localparam int unsigned LineShiftW = 4;

  localparam logic [5:0] CycTake = 6'd1;
  localparam logic [5:0] CycMean = 6'd2;
  localparam logic [5:0] CycAmp = 6'd3;
  localparam logic [5:0] CycMeanOut = 6'd4;
  localparam logic [5:0] CycRate = 6'd5;
  localparam logic [5:0] CycAmpOut = 6'd5;
  localparam logic [5:0] CycErr = 6'd7;

  // 2^16 / n
  localparam logic [31:0][16:0] InvCount = {
    17'd2114,
    17'd2185,
    17'd2260,
    17'd2341,
    17'd2427,
    17'd2521,
    17'd2621,
    17'd2731,
    17'd2849,
    17'd2979,
    17'd3121,
    17'd3277,
    17'd3449,
    17'd3641,
    17'd3855,
    17'd4096,
    17'd4369,
    17'd4681,
    17'd5041,
    17'd5461,
    17'd5958,
    17'd6554,
    17'd7282,
    17'd8192,
    17'd9362,
    17'd10923,
    17'd13107,
    17'd16384,
    17'd21845,
    17'd32768,
    17'd65536,
    17'd0
  };

  localparam logic signed [ErrW-1:0] ErrMax = {1'b0, {(ErrW - 1) {1'b1}}};
  localparam logic signed [ErrW-1:0] ErrMin = {1'b1, {(ErrW - 1) {1'b0}}};

  function automatic logic [4:0] lead32(input logic [SymRateW-1:0] value);
    logic [4:0] pos;
    pos = '0;
    for (int i = 0; i < SymRateW; i++) begin
      if (value[i]) begin
        pos = 5'(i);
      end
    end
    return pos;
  endfunction


  // ===========================================================================
  // Per-channel sums since the last update
  // ===========================================================================

  logic       [NumChan-1:0][  SumW-1:0] sum_q;
  logic       [NumChan-1:0][CountW-1:0] count_q;
  loop_mode_e [NumChan-1:0]             tag_q;
  logic                                 take;

  always_comb begin
    unique case (mode_i)
      LoopCostas:    take = 1'b1;
      LoopFllWide:   take = end8_i;
      LoopFllNarrow: take = end32_i;
      default:       take = 1'b0;
    endcase
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_sum
    logic take_we;
    logic add_we;
    logic fresh;

    assign take_we = busy_i && cyc_i == CycTake && take && sel_i[0][c];
    assign add_we  = contrib_i.valid && contrib_i.chan == ChanW'(c);
    assign fresh   = take_we || tag_q[c] != contrib_i.mode || count_q[c] == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum_q[c]   <= '0;
        count_q[c] <= '0;
        tag_q[c]   <= LoopHold;
      end else if (restart_i[c]) begin
        sum_q[c]   <= '0;
        count_q[c] <= '0;
      end else if (add_we && fresh) begin
        sum_q[c]   <= SumW'(contrib_i.value);
        count_q[c] <= CountW'(1);
        tag_q[c]   <= contrib_i.mode;
      end else if (add_we && count_q[c] != '1) begin
        sum_q[c]   <= $signed(sum_q[c]) + SumW'(contrib_i.value);
        count_q[c] <= count_q[c] + 1'b1;
      end else if (take_we) begin
        sum_q[c]   <= '0;
        count_q[c] <= '0;
      end
    end
  end

  // ===========================================================================
  // Mean, symbol energy and frequency scale on one multiplier
  // ===========================================================================

  logic signed [      SumW-1:0] take_sum_q;
  logic        [    CountW-1:0] take_count_q;
  logic                         take_q;
  logic                         change_q;
  loop_mode_e                   mode_q;
  mod_e                         mod_q;
  logic        [   RateOpW-1:0] rate_op_q;
  logic        [          15:0] amp_q;
  logic                         line_q;
  logic        [  SymRateW-1:0] rate_word_q;
  logic        [LineShiftW-1:0] line_shift_q;
  logic        [           4:0] rate_lead;
  logic signed [      ErrW-1:0] mean_q;
  logic signed [       OpW-1:0] mul_a;
  logic signed [       OpW-1:0] mul_b;
  logic signed [      MulW-1:0] mul_p;
  logic signed [      SumW-1:0] mean_in;

  // terms of the channel in service, one select copy per group of bits
  typedef struct packed {
    logic signed [SumW-1:0] sum;
    loop_mode_e             tag;
    logic [CountW-1:0]      count;
    mod_e                   modulation;
    logic [SymRateW-1:0]    sym_rate;
    logic [SymRateW-1:0]    line_rate;
    logic [15:0]            amp;
    logic signed [ErrW-1:0] hold;
  } take_pick_t;

  logic signed [NumChan-1:0][ErrW-1:0] hold_q;
  take_pick_t  [NumChan-1:0]           term;
  take_pick_t                          pick;
  logic signed [   ErrW-1:0]           hold_pick_q;

  for (genvar c = 0; c < NumChan; c++) begin : g_term
    assign term[c] = '{
            sum: sum_q[c],
            tag: tag_q[c],
            count: count_q[c],
            modulation: mod_i[c],
            sym_rate: sym_rate_i[c],
            line_rate: line_rate_i[c],
            amp: demod_i[c].amp,
            hold: hold_q[c]
        };
  end

  tg_cloop_pick #(
      .Width ($bits(take_pick_t)),
      .Ways  (NumChan),
      .Copies(3)
  ) u_pick (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .term_i(term),
      .sel_i (sel_i),
      .pick_o(pick)
  );

  always_ff @(posedge clk_i) begin
    if (busy_i && cyc_i == CycTake) begin
      take_sum_q   <= pick.sum;
      take_count_q <= (pick.tag == mode_i) ? pick.count : '0;
      take_q       <= take;
      change_q     <= change_i;
      mode_q       <= mode_i;
      mod_q        <= pick.modulation;
      rate_op_q    <= (pick.sym_rate[SymRateW-1:29] != '0) ? '1 : pick.sym_rate[28:12];
      amp_q        <= pick.amp;
      line_q       <= pick.sym_rate >= pick.line_rate;
      rate_word_q  <= pick.sym_rate;
      hold_pick_q  <= pick.hold;
    end
    if (busy_i && cyc_i == CycMean) begin
      line_shift_q <= (!line_q || rate_lead <= 5'(LineLead)) ? '0 : LineShiftW'(rate_lead - 5'(LineLead));
    end
    if (busy_i && cyc_i == CycMeanOut) begin
      mean_q <= sat_err(64'(mul_p) >>> 14);
    end
  end

  assign rate_lead = lead32(rate_word_q);

  // sum in Q6.11 for the mean
  assign mean_in   = take_sum_q >>> 2;

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    unique case (cyc_i)
      CycMean: begin
        mul_a = (mean_in > SumW'(ErrMax)) ? ErrMax : (mean_in < SumW'(ErrMin)) ? ErrMin :
            mean_in[OpW-1:0];
        mul_b = {1'b0, InvCount[take_count_q]};
      end
      CycAmp: begin
        mul_a = {2'b0, amp_q};
        mul_b = {2'b0, amp_q};
      end
      CycRate: begin
        mul_a = mean_q;
        mul_b = {1'b0, rate_op_q};
      end
      default: begin
      end
    endcase
  end

  tg_mul #(
      .AW    (OpW),
      .BW    (OpW),
      .Stages(2)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  (mul_a),
      .b_i  (mul_b),
      .p_o  (mul_p)
  );

  // ===========================================================================
  // Error and hold
  // ===========================================================================

  logic signed [ErrW-1:0] err_new;

  // 16 T Rs for the half-symbol FLL, 32 T Rs / P for the z FLL. The z FLL
  // terms arrive and its error leaves at a quarter (+-64 rad), because a
  // 16 rad limit on the mean would clip its noise at tens of ksym/s and lower
  // its gain. The loop filter scales it back up.
  //
  // After a line search both FLLs are scaled down by the rate, because their
  // noise would swamp the residual of the search. The z FLL keeps the square
  // root of that scale, so that it can still remove a coasted error slowly.
  always_comb begin
    if (take_count_q == '0) begin
      err_new = change_q ? '0 : hold_pick_q;
    end else begin
      unique case (mode_q)
        LoopFllWide: err_new = sat_err(64'(mul_p) >>> (5'd10 + 5'(line_shift_q)));
        LoopFllNarrow:
        err_new =
            sat_err(64'(mul_p) >>> (((mod_q == ModQpsk) ? 5'd11 : 5'd10) + 5'(line_shift_q >> 1)));
        default: err_new = mean_q;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else if (busy_i && cyc_i == CycErr) begin
      err_o <= err_new;
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_hold
    logic hold_we;
    logic amp_we;

    assign hold_we = busy_i && cyc_i == CycErr && sel_i[0][c] && (take_q || change_q);
    assign amp_we  = busy_i && cyc_i == CycAmpOut && sel_i[0][c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q[c]      <= '0;
        amplitude_o[c] <= '0;
      end else begin
        if (restart_i[c]) begin
          hold_q[c] <= '0;
        end else if (hold_we) begin
          hold_q[c] <= err_new;
        end
        if (amp_we) begin
          amplitude_o[c] <= (mul_p >>> EnergyShift > MulW'(16'hffff)) ? 16'hffff :
              16'(mul_p >>> EnergyShift);
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(a_err_known, err_o)
  `TG_ASSERT(a_sel_onehot, !busy_i || $onehot(sel_i[0]))
  `TG_ASSERT(a_contrib_mode,
             !contrib_i.valid || contrib_i.mode inside {LoopCostas, LoopFllWide, LoopFllNarrow})

endmodule
