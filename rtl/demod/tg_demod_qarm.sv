// -----------------------------------------------------------------------------
// tg_demod_qarm.sv : UQPSK Q arm and Q symbol alignment
// -----------------------------------------------------------------------------

module tg_demod_qarm
  import tg_pkg::*;
  import tg_demod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sym_iq_t                  sym_i,
    input chan_cfg_t  [NumChan-1:0] cfg_i,
    input sup_state_e [NumChan-1:0] state_i,

    output qsym_t                          qsym_o,
    output logic  [NumChan-1:0][QPosW-1:0] offset_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned NumPos = 2 ** QPosW;
  localparam int unsigned QSumW = SymIqW + QPosW;
  localparam int unsigned ProdW = 2 * SymIqW;
  localparam int unsigned CorrW = ProdW + 2;
  localparam int unsigned CorrShift = 6;
  localparam int unsigned MulLat = 2;
  localparam logic signed [CorrW-1:0] CorrMax = {1'b0, {(CorrW - 1) {1'b1}}};

  // ===========================================================================
  // Channel modes
  // ===========================================================================

  logic [NumChan-1:0]            run;
  logic [NumChan-1:0]            track;
  logic [NumChan-1:0]            keep;
  logic [NumChan-1:0][QPosW-1:0] log2_rate;

  for (genvar c = 0; c < NumChan; c++) begin : g_mode
    assign run[c] = cfg_i[c].enable && (cfg_i[c].modulation == ModUqpsk);
    assign track[c] = state_i[c] == SupTrack;
    assign keep[c] = (state_i[c] == SupTrack) || (state_i[c] == SupCoast);

    // ratios above 2^3 are taken as 2^3
    assign log2_rate[c] = (cfg_i[c].demod.q_rate_log2 > 3'(QPosW)) ? QPosW'(QPosW) :
        QPosW'(cfg_i[c].demod.q_rate_log2);
  end

  // ===========================================================================
  // Q symbol accumulation
  // ===========================================================================

  logic signed [NumChan-1:0][SymIqW-1:0] prev_q;
  logic        [NumChan-1:0]             have_prev_q;
  logic        [NumChan-1:0][ QPosW-1:0] count_q;
  logic signed [NumChan-1:0][ QSumW-1:0] qsum_q;
  logic        [NumChan-1:0][ QPosW-1:0] offset_q;
  logic        [NumChan-1:0]             in_we;

  logic        [  ChanW-1:0]             in_chan;
  logic        [  QPosW-1:0]             in_mask;
  logic        [  QPosW-1:0]             in_pos;
  logic                                  in_first;
  logic                                  in_last;
  logic signed [  QSumW-1:0]             in_sum;

  assign in_chan  = sym_i.chan;
  assign in_mask  = QPosW'((1 << log2_rate[in_chan]) - 1);
  assign in_pos   = count_q[in_chan] & in_mask;
  assign in_first = in_pos == offset_q[in_chan];
  assign in_last  = in_pos == ((offset_q[in_chan] - QPosW'(1)) & in_mask);
  assign in_sum   = in_first ? QSumW'(sym_i.q) : $signed(qsum_q[in_chan]) + QSumW'(sym_i.q);

  for (genvar c = 0; c < NumChan; c++) begin : g_acc
    assign in_we[c] = sym_i.valid && (sym_i.chan == ChanW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prev_q[c]      <= '0;
        have_prev_q[c] <= 1'b0;
        count_q[c]     <= '0;
        qsum_q[c]      <= '0;
      end else if (!run[c]) begin
        prev_q[c]      <= '0;
        have_prev_q[c] <= 1'b0;
        count_q[c]     <= '0;
        qsum_q[c]      <= '0;
      end else if (in_we[c]) begin
        prev_q[c]      <= sym_i.q;
        have_prev_q[c] <= 1'b1;
        count_q[c]     <= count_q[c] + QPosW'(1);
        qsum_q[c]      <= in_sum;
      end
    end
  end

  // ===========================================================================
  // Q symbol output
  // ===========================================================================

  logic                    q1_valid_q;
  logic                    q1_emit_q;
  logic        [ChanW-1:0] q1_chan_q;
  logic        [QPosW-1:0] q1_pos_q;
  logic        [QPosW-1:0] q1_log2_q;
  logic                    q1_corr_q;
  logic signed [QSumW-1:0] q1_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q1_valid_q <= 1'b0;
      q1_emit_q  <= 1'b0;
    end else begin
      q1_valid_q <= sym_i.valid && run[in_chan];
      q1_emit_q  <= sym_i.valid && run[in_chan] && in_last;
    end
  end

  always_ff @(posedge clk_i) begin
    q1_chan_q <= in_chan;
    q1_pos_q  <= in_pos;
    q1_log2_q <= log2_rate[in_chan];
    q1_corr_q <= have_prev_q[in_chan] && track[in_chan];
    q1_sum_q  <= in_sum;
  end

  logic                    q2_emit_q;
  logic        [ChanW-1:0] q2_chan_q;
  logic        [QPosW-1:0] q2_log2_q;
  logic signed [QSumW-1:0] q2_round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q2_emit_q <= 1'b0;
    end else begin
      q2_emit_q <= q1_emit_q;
    end
  end

  always_ff @(posedge clk_i) begin
    q2_chan_q  <= q1_chan_q;
    q2_log2_q  <= q1_log2_q;
    q2_round_q <= q1_sum_q + ((QSumW'(1) << q1_log2_q) >>> 1);
  end

  // mean of the I-rate integrals, in the scale of one of them
  logic                     qsym_valid_q;
  logic        [ ChanW-1:0] qsym_chan_q;
  logic signed [SymIqW-1:0] qsym_value_q;
  logic signed [ QSumW-1:0] q2_mean;

  assign q2_mean = q2_round_q >>> q2_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qsym_valid_q <= 1'b0;
    end else begin
      qsym_valid_q <= q2_emit_q;
    end
  end

  always_ff @(posedge clk_i) begin
    qsym_chan_q  <= q2_chan_q;
    qsym_value_q <= SymIqW'(q2_mean);
  end

  assign qsym_o = '{valid: qsym_valid_q, chan: qsym_chan_q, value: qsym_value_q};

  // ===========================================================================
  // Boundary correlation per position
  // ===========================================================================

  logic signed [ProdW-1:0] corr_prod;

  tg_mul #(
      .AW    (SymIqW),
      .BW    (SymIqW),
      .Stages(MulLat)
  ) u_mul_corr (
      .clk_i(clk_i),
      .a_i  (sym_i.q),
      .b_i  ($signed(prev_q[in_chan])),
      .p_o  (corr_prod)
  );

  // one tag stage, because the multiplier registers its own operands
  logic             corr_valid_q;
  logic [ChanW-1:0] corr_chan_q;
  logic [QPosW-1:0] corr_pos_q;
  logic [QPosW-1:0] corr_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_valid_q <= 1'b0;
      corr_chan_q  <= '0;
      corr_pos_q   <= '0;
      corr_log2_q  <= '0;
    end else begin
      corr_valid_q <= q1_valid_q && q1_corr_q;
      corr_chan_q  <= q1_chan_q;
      corr_pos_q   <= q1_pos_q;
      corr_log2_q  <= q1_log2_q;
    end
  end

  logic signed [NumChan-1:0][NumPos-1:0][CorrW-1:0] corr_q;

  logic                                             c1_valid_q;
  logic        [  ChanW-1:0]                        c1_chan_q;
  logic        [  QPosW-1:0]                        c1_pos_q;
  logic        [  QPosW-1:0]                        c1_log2_q;
  logic signed [  CorrW-1:0]                        c1_old_q;
  logic signed [  CorrW-1:0]                        c1_prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= corr_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c1_chan_q <= corr_chan_q;
    c1_pos_q  <= corr_pos_q;
    c1_log2_q <= corr_log2_q;
    c1_old_q  <= $signed(corr_q[corr_chan_q][corr_pos_q]);
    c1_prod_q <= CorrW'(corr_prod);
  end

  // the sum is selected in one stage and updated in the next
  logic                    u1_valid_q;
  logic        [ChanW-1:0] u1_chan_q;
  logic        [QPosW-1:0] u1_pos_q;
  logic        [QPosW-1:0] u1_log2_q;
  logic signed [CorrW-1:0] u1_old_q;
  logic signed [CorrW-1:0] u1_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_valid_q <= 1'b0;
    end else begin
      u1_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    u1_chan_q <= c1_chan_q;
    u1_pos_q  <= c1_pos_q;
    u1_log2_q <= c1_log2_q;
    u1_old_q  <= c1_old_q;
    u1_step_q <= c1_prod_q - c1_old_q;
  end

  logic signed [CorrW-1:0] corr_next;

  assign corr_next = u1_old_q + (u1_step_q >>> CorrShift);

  for (genvar c = 0; c < NumChan; c++) begin : g_corr
    for (genvar p = 0; p < NumPos; p++) begin : g_pos
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          corr_q[c][p] <= '0;
        end else if (!run[c] || !keep[c]) begin
          corr_q[c][p] <= '0;
        end else if (u1_valid_q && (u1_chan_q == ChanW'(c)) && (u1_pos_q == QPosW'(p))) begin
          corr_q[c][p] <= corr_next;
        end
      end
    end
  end

  // ===========================================================================
  // Smallest sum over the positions
  // ===========================================================================

  typedef struct packed {
    logic signed [CorrW-1:0] value;
    logic [QPosW-1:0]        pos;
  } cand_t;

  function automatic cand_t smaller(cand_t a, cand_t b);
    return (b.value < a.value) ? b : a;
  endfunction

  // the tree reads the sums one cycle after the write
  logic                 c2_valid_q;
  logic                 l1_valid_q;
  logic  [   ChanW-1:0] c2_chan_q;
  logic  [   QPosW-1:0] c2_log2_q;
  logic                 m1_valid_q;
  logic  [   ChanW-1:0] m1_chan_q;
  cand_t [NumPos/2-1:0] m1_q;
  cand_t [  NumPos-1:0] leaf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
      l1_valid_q <= 1'b0;
      m1_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= u1_valid_q;
      l1_valid_q <= c2_valid_q;
      m1_valid_q <= l1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c2_chan_q <= u1_chan_q;
    c2_log2_q <= u1_log2_q;
  end

  // positions beyond the ratio never win
  logic signed [NumPos-1:0][CorrW-1:0] leaf_value;

  for (genvar p = 0; p < NumPos; p++) begin : g_leaf
    assign leaf_value[p] = (p > ((1 << c2_log2_q) - 1)) ? CorrMax : corr_q[c2_chan_q][p];
    assign leaf[p]       = '{value: leaf_value[p], pos: QPosW'(p)};
  end

  // the leaves are registered before the first comparison
  logic  [ ChanW-1:0] l1_chan_q;
  cand_t [NumPos-1:0] leaf_q;

  always_ff @(posedge clk_i) begin
    l1_chan_q <= c2_chan_q;
    leaf_q    <= leaf;
  end

  always_ff @(posedge clk_i) begin
    m1_chan_q <= l1_chan_q;
    for (int p = 0; p < NumPos / 2; p++) begin
      m1_q[p] <= smaller(leaf_q[2*p], leaf_q[2*p+1]);
    end
  end

  logic                 m2_valid_q;
  logic  [   ChanW-1:0] m2_chan_q;
  cand_t [NumPos/4-1:0] m2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_valid_q <= 1'b0;
    end else begin
      m2_valid_q <= m1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    m2_chan_q <= m1_chan_q;
    for (int p = 0; p < NumPos / 4; p++) begin
      m2_q[p] <= smaller(m1_q[2*p], m1_q[2*p+1]);
    end
  end

  cand_t best;

  assign best = smaller(m2_q[0], m2_q[1]);

  for (genvar c = 0; c < NumChan; c++) begin : g_offset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        offset_q[c] <= '0;
      end else if (!run[c]) begin
        offset_q[c] <= '0;
      end else if (m2_valid_q && (m2_chan_q == ChanW'(c)) && track[c]) begin
        offset_q[c] <= best.pos;
      end
    end
  end

  assign offset_o = offset_q;

  logic unused_bits;

  assign unused_bits = ^{
          sym_i.timing_lock,
          sym_i.i,
          sym_i.h1_i,
          sym_i.h1_q,
          sym_i.h2_i,
          sym_i.h2_q,
          sym_i.t_end,
          q2_mean[QSumW-1:SymIqW],
          best.value
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(a_qsym_valid_known, qsym_o.valid)
  `TG_ASSERT_KNOWN(a_offset_known, offset_o)
  `TG_ASSERT_NEXT(a_qsym_spacing, qsym_o.valid, !qsym_o.valid)
  `TG_ASSERT_INIT(a_tree_size, NumPos == 8)

endmodule
