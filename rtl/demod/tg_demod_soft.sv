// -----------------------------------------------------------------------------
// tg_demod_soft.sv : digital gain and 8-bit soft symbols
// -----------------------------------------------------------------------------

module tg_demod_soft
  import tg_pkg::*;
  import tg_demod_pkg::*;
  import tg_math_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sym_iq_t                             sym_i,
    input qsym_t                               qsym_i,
    input chan_cfg_t [NumChan-1:0]             cfg_i,
    input logic      [NumChan-1:0][SymIqW-1:0] amp_i,

    output soft_sym_t soft_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned TargetW = 8;
  localparam int unsigned ScaleW = 17;
  localparam int unsigned GainW = 17;  // unsigned, soft value = value * gain / 2^16
  localparam int unsigned GainShift = 16;
  localparam int unsigned ProdW = SymIqW + GainW + 1;

  // 2^16 and 2^16 sqrt(2): a QPSK arm carries S / sqrt(2)
  localparam logic [ScaleW-1:0] ScaleUnit = 17'd65536;
  localparam logic [ScaleW-1:0] ScaleQpsk = 17'd92682;

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned NumPush = 3;


  typedef struct packed {
    logic [ChanW-1:0]         chan;
    logic                     q_branch;
    logic signed [SymIqW-1:0] value;
  } entry_t;

  // ===========================================================================
  // Gains
  // ===========================================================================

  logic [NumChan-1:0][TargetW-1:0] target;
  logic [NumChan-1:0][ ScaleW-1:0] scale;
  logic [NumChan-1:0][  GainW-1:0] gain;

  for (genvar c = 0; c < NumChan; c++) begin : g_target
    assign target[c] = cfg_i[c].demod.soft_target;
    assign scale[c]  = (cfg_i[c].modulation == ModQpsk) ? ScaleQpsk : ScaleUnit;
  end

  tg_demod_recip #(
      .FactorW (TargetW),
      .ScaleW  (ScaleW),
      .NumShift(0),
      .DenW    (SymIqW),
      .QuoW    (GainW)
  ) u_recip (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .factor_i(target),
      .scale_i (scale),
      .den_i   (amp_i),
      .quo_o   (gain)
  );

  // ===========================================================================
  // Symbol selection by modulation
  // ===========================================================================

  logic                 sym_enable;
  mod_e                 sym_mod;
  logic                 sym_subcarrier;
  logic                 qsym_enable;
  mod_e                 qsym_mod;
  logic   [NumPush-1:0] push;
  entry_t [NumPush-1:0] push_entry;

  assign sym_enable     = cfg_i[sym_i.chan].enable;
  assign sym_mod        = cfg_i[sym_i.chan].modulation;
  assign sym_subcarrier = cfg_i[sym_i.chan].demod.subcarrier;
  assign qsym_enable    = cfg_i[qsym_i.chan].enable;
  assign qsym_mod       = cfg_i[qsym_i.chan].modulation;

  // I, then the QPSK Q arm, then the UQPSK Q symbol
  assign push[0]        = sym_i.valid && sym_enable && ((sym_mod != ModPm) || sym_subcarrier);
  assign push[1]        = sym_i.valid && sym_enable && (sym_mod == ModQpsk);
  assign push[2]        = qsym_i.valid && qsym_enable && (qsym_mod == ModUqpsk);

  assign push_entry[0]  = '{chan: sym_i.chan, q_branch: 1'b0, value: sym_i.i};
  assign push_entry[1]  = '{chan: sym_i.chan, q_branch: 1'b1, value: sym_i.q};
  assign push_entry[2]  = '{chan: qsym_i.chan, q_branch: 1'b1, value: qsym_i.value};

  // ===========================================================================
  // Queue
  // ===========================================================================

  entry_t [QueueDepth-1:0]           queue_q;
  logic   [      PtrW-1:0]           wr_ptr_q;
  logic   [      PtrW-1:0]           rd_ptr_q;
  logic   [    CountW-1:0]           count_q;
  logic   [   NumPush-1:0][PtrW-1:0] push_slot;
  logic   [    CountW-1:0]           push_count;
  logic                              pop;

  always_comb begin
    push_count = '0;
    for (int k = 0; k < NumPush; k++) begin
      push_slot[k] = wr_ptr_q + PtrW'(push_count);
      push_count   = push_count + CountW'(push[k]);
    end
  end

  assign pop = count_q != '0;

  for (genvar e = 0; e < QueueDepth; e++) begin : g_queue
    always_ff @(posedge clk_i) begin
      if (push[0] && (push_slot[0] == PtrW'(e))) begin
        queue_q[e] <= push_entry[0];
      end else if (push[1] && (push_slot[1] == PtrW'(e))) begin
        queue_q[e] <= push_entry[1];
      end else if (push[2] && (push_slot[2] == PtrW'(e))) begin
        queue_q[e] <= push_entry[2];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrW'(push_count);
      rd_ptr_q <= rd_ptr_q + PtrW'(pop);
      count_q  <= count_q + push_count - CountW'(pop);
    end
  end

  // ===========================================================================
  // Gain multiply, round and saturate
  // ===========================================================================

  logic                    head_valid_q;
  entry_t                  head_q;
  logic        [GainW-1:0] head_gain_q;
  logic signed [ProdW-1:0] product;
  logic        [      2:0] valid_pipe_q;
  entry_t      [      2:0] entry_pipe_q;
  logic signed [ProdW-1:0] rounded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      valid_pipe_q <= '0;
    end else begin
      head_valid_q <= pop;
      valid_pipe_q <= {valid_pipe_q[1:0], head_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    head_q       <= queue_q[rd_ptr_q];
    head_gain_q  <= gain[queue_q[rd_ptr_q].chan];
    entry_pipe_q <= {entry_pipe_q[1:0], head_q};
    rounded_q    <= (product + (ProdW'(1) <<< (GainShift - 1))) >>> GainShift;
  end

  tg_mul #(
      .AW    (SymIqW),
      .BW    (GainW + 1),
      .Stages(2)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  (head_q.value),
      .b_i  ({1'b0, head_gain_q}),
      .p_o  (product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_o <= '0;
    end else begin
      soft_o.valid    <= valid_pipe_q[2];
      soft_o.chan     <= entry_pipe_q[2].chan;
      soft_o.q_branch <= entry_pipe_q[2].q_branch;
      soft_o.value    <= SoftW'(sat_sym(MathW'(rounded_q), SoftW));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_inputs;
  assign unused_inputs = ^{
    sym_i.timing_lock,
    sym_i.h1_i,
    sym_i.h1_q,
    sym_i.h2_i,
    sym_i.h2_q,
    sym_i.t_end,
    entry_pipe_q[2].value
  };

  `TG_ASSERT_KNOWN(a_soft_valid_known, soft_o.valid)
  `TG_ASSERT(a_queue_no_overflow, count_q + push_count - CountW'(pop) <= CountW'(QueueDepth))
  `TG_ASSERT_IMPL(a_soft_range, soft_o.valid, soft_o.value != -8'sd128)
  `TG_ASSERT_IMPL(a_branch_order, push[0] && push[1], push_slot[1] == push_slot[0] + PtrW'(1))

endmodule
