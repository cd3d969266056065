// -----------------------------------------------------------------------------
// tg_demod_qarm.sv : UQPSK Q arm and Q symbol alignment
// -----------------------------------------------------------------------------

module tg_demod_qarm
  import tg_pkg::*;
  import tg_math_pkg::*;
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
  localparam int unsigned CorrShift = 8;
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
  // Symbol input
  // ===========================================================================

  // a local copy, so the symbol register of the synchronizer drives few loads
  logic                     in_valid_q;
  logic        [ ChanW-1:0] in_chan_q;
  logic signed [SymIqW-1:0] in_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= sym_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    in_chan_q <= sym_i.chan;
    in_q_q    <= sym_i.q;
  end

  // ===========================================================================
  // Channel state read
  // ===========================================================================

  logic signed [NumChan-1:0][SymIqW-1:0] prev_q;
  logic        [NumChan-1:0]             have_prev_q;
  logic        [NumChan-1:0][ QPosW-1:0] count_q;
  logic signed [NumChan-1:0][ QSumW-1:0] qsum_q;
  logic        [NumChan-1:0][ QPosW-1:0] offset_q;

  logic                                  rd_valid_q;
  logic        [  ChanW-1:0]             rd_chan_q;
  logic signed [ SymIqW-1:0]             rd_q_q;
  logic signed [ SymIqW-1:0]             rd_prev_q;
  logic                                  rd_corr_q;
  logic        [  QPosW-1:0]             rd_count_q;
  logic        [  QPosW-1:0]             rd_offset_q;
  logic        [  QPosW-1:0]             rd_log2_q;
  logic signed [  QSumW-1:0]             rd_qsum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= in_valid_q && run[in_chan_q];
    end
  end

  always_ff @(posedge clk_i) begin
    rd_chan_q   <= in_chan_q;
    rd_q_q      <= in_q_q;
    rd_prev_q   <= prev_q[in_chan_q];
    rd_corr_q   <= have_prev_q[in_chan_q] && track[in_chan_q];
    rd_count_q  <= count_q[in_chan_q];
    rd_offset_q <= offset_q[in_chan_q];
    rd_log2_q   <= log2_rate[in_chan_q];
    rd_qsum_q   <= qsum_q[in_chan_q];
  end

  // ===========================================================================
  // Q symbol accumulation
  // ===========================================================================

  logic        [NumChan-1:0] acc_we;
  logic        [  QPosW-1:0] acc_mask;
  logic        [  QPosW-1:0] acc_pos;
  logic                      acc_first;
  logic                      acc_last;
  logic signed [  QSumW-1:0] acc_sum;

  assign acc_mask  = QPosW'((1 << rd_log2_q) - 1);
  assign acc_pos   = rd_count_q & acc_mask;
  assign acc_first = acc_pos == rd_offset_q;
  assign acc_last  = acc_pos == ((rd_offset_q - QPosW'(1)) & acc_mask);
  assign acc_sum   = acc_first ? QSumW'(rd_q_q) : rd_qsum_q + QSumW'(rd_q_q);

  // A channel's state is read one cycle before it is written, which is safe
  // because the symbols of one channel are at least 4 cycles apart.
  for (genvar c = 0; c < NumChan; c++) begin : g_acc
    assign acc_we[c] = rd_valid_q && (rd_chan_q == ChanW'(c));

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
      end else if (acc_we[c]) begin
        prev_q[c]      <= rd_q_q;
        have_prev_q[c] <= 1'b1;
        count_q[c]     <= rd_count_q + QPosW'(1);
        qsum_q[c]      <= acc_sum;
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
  logic signed [QSumW-1:0] q1_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q1_valid_q <= 1'b0;
      q1_emit_q  <= 1'b0;
    end else begin
      q1_valid_q <= rd_valid_q && rd_corr_q;
      q1_emit_q  <= rd_valid_q && acc_last;
    end
  end

  always_ff @(posedge clk_i) begin
    q1_chan_q <= rd_chan_q;
    q1_pos_q  <= acc_pos;
    q1_log2_q <= rd_log2_q;
    q1_sum_q  <= acc_sum;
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
      .a_i  (rd_q_q),
      .b_i  (rd_prev_q),
      .p_o  (corr_prod)
  );

  // one tag stage, because the multiplier registers its own operands
  logic             corr_valid_q;
  logic [ChanW-1:0] corr_chan_q;
  logic [ChanW-1:0] corr_chan_n_q;
  logic [QPosW-1:0] corr_pos_q;
  logic [QPosW-1:0] corr_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_valid_q  <= 1'b0;
      corr_chan_q   <= '0;
      corr_chan_n_q <= '1;
      corr_pos_q    <= '0;
      corr_log2_q   <= '0;
    end else begin
      corr_valid_q  <= q1_valid_q;
      corr_chan_q   <= q1_chan_q;
      corr_chan_n_q <= ~q1_chan_q;
      corr_pos_q    <= q1_pos_q;
      corr_log2_q   <= q1_log2_q;
    end
  end

  // Every update reads the sums of all positions of its channel once, for
  // the update and for the comparison. The channel is held twice, the second
  // copy inverted so that synthesis does not merge the two, and each copy
  // selects half of the positions.
  localparam int unsigned HalfPos = NumPos / 2;
  localparam int unsigned NumSum = NumChan * NumPos;

  logic signed [NumChan-1:0][NumPos-1:0][CorrW-1:0] corr_q;

  logic                                             w_valid_q;
  logic        [  ChanW-1:0]                        w_chan_q;
  logic        [  QPosW-1:0]                        w_pos_q;
  logic        [  QPosW-1:0]                        w_log2_q;
  logic signed [  CorrW-1:0]                        w_prod_q;
  logic signed [ NumPos-1:0][ CorrW-1:0]            w_sums_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else begin
      w_valid_q <= corr_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    w_chan_q <= corr_chan_q;
    w_pos_q  <= corr_pos_q;
    w_log2_q <= corr_log2_q;
    w_prod_q <= CorrW'(corr_prod);
    for (int p = 0; p < HalfPos; p++) begin
      w_sums_q[p]         <= corr_q[corr_chan_q][p];
      w_sums_q[p+HalfPos] <= corr_q[~corr_chan_n_q][p+HalfPos];
    end
  end

  // The sum to update is read in the same cycle through a one-hot select of
  // channel and position, so the subtraction that follows starts at a register.
  logic        [NumSum-1:0] corr_hot_q;
  pick_set_t                corr_set;
  logic signed [ CorrW-1:0] w_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_hot_q <= '0;
    end else begin
      corr_hot_q <= NumSum'(1) << {q1_chan_q, q1_pos_q};
    end
  end

  always_comb begin
    corr_set = '0;
    for (int c = 0; c < NumChan; c++) begin
      for (int p = 0; p < NumPos; p++) begin
        corr_set[c*NumPos+p] = MathW'(corr_q[c][p]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    w_old_q <= CorrW'(pick_hot(PickMax'(corr_hot_q), corr_set));
  end

  logic                                u_valid_q;
  logic        [ ChanW-1:0]            u_chan_q;
  logic        [ QPosW-1:0]            u_pos_q;
  logic        [ QPosW-1:0]            u_log2_q;
  logic signed [ CorrW-1:0]            u_old_q;
  logic signed [ CorrW-1:0]            u_step_q;
  logic signed [NumPos-1:0][CorrW-1:0] u_sums_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_valid_q <= 1'b0;
    end else begin
      u_valid_q <= w_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    u_chan_q <= w_chan_q;
    u_pos_q  <= w_pos_q;
    u_log2_q <= w_log2_q;
    u_old_q  <= w_old_q;
    u_step_q <= w_prod_q - w_old_q;
    u_sums_q <= w_sums_q;
  end

  logic signed [CorrW-1:0] corr_next;

  assign corr_next = u_old_q + (u_step_q >>> CorrShift);

  for (genvar c = 0; c < NumChan; c++) begin : g_corr
    for (genvar p = 0; p < NumPos; p++) begin : g_pos
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          corr_q[c][p] <= '0;
        end else if (!run[c] || !keep[c]) begin
          corr_q[c][p] <= '0;
        end else if (u_valid_q && (u_chan_q == ChanW'(c)) && (u_pos_q == QPosW'(p))) begin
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

  // the leaves hold the channel's sums with the new one in place
  logic                                  l1_valid_q;
  logic        [   ChanW-1:0]            l1_chan_q;
  cand_t       [  NumPos-1:0]            leaf;
  cand_t       [  NumPos-1:0]            leaf_q;
  logic                                  m1_valid_q;
  logic        [   ChanW-1:0]            m1_chan_q;
  cand_t       [NumPos/2-1:0]            m1_q;

  // positions beyond the ratio never win
  logic signed [  NumPos-1:0][CorrW-1:0] leaf_value;

  for (genvar p = 0; p < NumPos; p++) begin : g_leaf
    assign leaf_value[p] = (p > ((1 << u_log2_q) - 1)) ? CorrMax :
        (u_pos_q == QPosW'(p)) ? corr_next : u_sums_q[p];
    assign leaf[p] = '{value: leaf_value[p], pos: QPosW'(p)};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q <= 1'b0;
      m1_valid_q <= 1'b0;
    end else begin
      l1_valid_q <= u_valid_q;
      m1_valid_q <= l1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    l1_chan_q <= u_chan_q;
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
  `TG_ASSERT_IMPL(a_sum_hot, corr_valid_q, corr_hot_q == NumSum'(1) << {corr_chan_q, corr_pos_q})
  `TG_ASSERT_INIT(a_sum_count, NumSum <= PickMax)
  `TG_ASSERT_KNOWN(a_offset_known, offset_o)
  `TG_ASSERT_NEXT(a_qsym_spacing, qsym_o.valid, !qsym_o.valid)
  `TG_ASSERT_INIT(a_tree_size, NumPos == 8)

  // the sums are read two cycles before they are written
  `TG_ASSERT_IMPL(a_update_spacing, u_valid_q, !w_valid_q && !corr_valid_q)
  `TG_ASSERT_IMPL(a_read_spacing, acc_we != '0, !in_valid_q)

endmodule
