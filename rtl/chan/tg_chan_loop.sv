// -----------------------------------------------------------------------------
// tg_chan_loop.sv : loop branch CIC decimating by 64
// -----------------------------------------------------------------------------

module tg_chan_loop
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    in_valid_i,
    input logic        [ChanW-1:0] in_chan_i,
    input logic                    in_dec_i,
    input logic signed [  CsW-1:0] in_re_i,
    input logic signed [  CsW-1:0] in_im_i,

    input logic             emit_i,
    input logic [ChanW-1:0] emit_chan_i,

    output loop_sample_t loop_o
);

  `include "tg_assert.svh"

  localparam int unsigned Order = 2;
  localparam int unsigned Rate = DecLoop / DecCh;  // 64
  localparam int unsigned IntW = CsW + Order * $clog2(Rate);  // 28
  localparam int unsigned Shift = Order * $clog2(Rate) - (LoopW - CsW);

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic signed [  CsW-1:0] x_re_q;
  logic signed [  CsW-1:0] x_im_q;
  logic        [ChanW-1:0] x_chan_q;
  logic                    x_valid_q;
  logic                    x_dec_q;

  always_ff @(posedge clk_i) begin
    x_re_q <= in_re_i;
    x_im_q <= in_im_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_chan_q  <= '0;
      x_valid_q <= 1'b0;
      x_dec_q   <= 1'b0;
    end else begin
      x_chan_q  <= in_chan_i;
      x_valid_q <= in_valid_i;
      x_dec_q   <= in_valid_i && in_dec_i;
    end
  end

  // ===========================================================================
  // Integrators and combs
  // ===========================================================================

  // Every step reads its channel's register through a one-hot select, adds
  // once and writes back through the channel's enable. Its result is also
  // registered for the next step, which therefore never reads the previous
  // step's registers. The one-hot select is kept per part, so no select bit
  // drives both parts. Integrators and combs wrap modulo 2^IntW by design.
  localparam int unsigned NumPart = 2;  // re, im
  localparam int unsigned NumStep = 4;  // int1, int2, comb1, comb2
  localparam logic [NumStep-1:0] StepComb = 4'b1100;

  logic signed [   IntW-1:0] step_in       [NumStep] [NumPart];
  logic signed [   IntW-1:0] step_q        [NumStep] [NumPart];
  logic        [  ChanW-1:0] step_chan     [NumStep];
  logic        [NumStep-1:0] step_valid;
  logic        [  ChanW-1:0] int1_chan_q;
  logic        [  ChanW-1:0] int2_chan_q;
  logic                      int1_valid_q;
  logic                      int1_dec_q;
  logic                      int2_dec_q;
  logic        [  ChanW-1:0] comb1_chan_q;
  logic        [  ChanW-1:0] comb2_chan_q;
  logic                      comb1_valid_q;
  logic                      comb2_valid_q;

  assign step_in[0][0] = IntW'(x_re_q);
  assign step_in[0][1] = IntW'(x_im_q);
  for (genvar s = 1; s < NumStep; s++) begin : g_step_in
    assign step_in[s] = step_q[s-1];
  end

  // channel of each step one cycle ahead, for its one-hot register
  assign step_chan[0] = in_chan_i;
  assign step_chan[1] = x_chan_q;
  assign step_chan[2] = int1_chan_q;
  assign step_chan[3] = int2_chan_q;
  assign step_valid   = {comb1_valid_q, int2_dec_q, int1_valid_q, x_valid_q};

  // A channel's register is written at most once every 16 cycles, so its
  // value is picked one cycle before the step that adds to it, and the step
  // holds the adder alone.
  for (genvar s = 0; s < NumStep; s++) begin : g_step
    for (genvar p = 0; p < NumPart; p++) begin : g_part
      logic        [NumChan-1:0] onehot_q;
      logic signed [   IntW-1:0] held_q      [NumChan];
      logic signed [   IntW-1:0] pick;
      logic signed [   IntW-1:0] held_pick_q;
      logic signed [   IntW-1:0] result;
      logic signed [   IntW-1:0] kept;

      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          onehot_q <= '0;
        end else begin
          for (int c = 0; c < NumChan; c++) begin
            onehot_q[c] <= (step_chan[s] == ChanW'(c));
          end
        end
      end

      always_comb begin
        pick = '0;
        for (int c = 0; c < NumChan; c++) begin
          if (step_chan[s] == ChanW'(c)) begin
            pick = held_q[c];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        held_pick_q <= pick;
      end

      // an integrator keeps its sum, a comb keeps its input
      if (StepComb[s]) begin : g_comb
        assign result = step_in[s][p] - held_pick_q;
        assign kept   = step_in[s][p];
      end else begin : g_integ
        assign result = held_pick_q + step_in[s][p];
        assign kept   = result;
      end

      for (genvar c = 0; c < NumChan; c++) begin : g_chan
        always_ff @(posedge clk_i) begin
          if (step_valid[s] && onehot_q[c]) begin
            held_q[c] <= kept;
          end
        end
      end

      always_ff @(posedge clk_i) begin
        step_q[s][p] <= result;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int1_chan_q   <= '0;
      int2_chan_q   <= '0;
      int1_valid_q  <= 1'b0;
      int1_dec_q    <= 1'b0;
      int2_dec_q    <= 1'b0;
      comb1_chan_q  <= '0;
      comb2_chan_q  <= '0;
      comb1_valid_q <= 1'b0;
      comb2_valid_q <= 1'b0;
    end else begin
      int1_chan_q   <= x_chan_q;
      int2_chan_q   <= int1_chan_q;
      int1_valid_q  <= x_valid_q;
      int1_dec_q    <= x_dec_q;
      int2_dec_q    <= int1_dec_q;
      comb1_valid_q <= int2_dec_q;
      comb2_valid_q <= comb1_valid_q;
      if (int2_dec_q) begin
        comb1_chan_q <= int2_chan_q;
      end
      if (comb1_valid_q) begin
        comb2_chan_q <= comb1_chan_q;
      end
    end
  end

  // ===========================================================================
  // Gain and output slot
  // ===========================================================================

  // The result waits for its channel's slot. The next channel's result comes
  // at least 260 cycles later, so one register is enough.
  logic signed  [ IntW-1:0] round_re;
  logic signed  [ IntW-1:0] round_im;
  logic signed  [LoopW-1:0] result_re_q;
  logic signed  [LoopW-1:0] result_im_q;
  logic         [ChanW-1:0] result_chan_q;
  loop_sample_t             loop_q;

  assign round_re = step_q[NumStep-1][0] + IntW'(1 << (Shift - 1));
  assign round_im = step_q[NumStep-1][1] + IntW'(1 << (Shift - 1));

  always_ff @(posedge clk_i) begin
    if (comb2_valid_q) begin
      result_re_q <= LoopW'(round_re >>> Shift);
      result_im_q <= LoopW'(round_im >>> Shift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_chan_q <= '0;
    end else if (comb2_valid_q) begin
      result_chan_q <= comb2_chan_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_q <= '0;
    end else begin
      loop_q.valid <= emit_i;
      loop_q.chan  <= emit_chan_i;
      if (emit_i) begin
        loop_q.re <= result_re_q;
        loop_q.im <= result_im_q;
      end
    end
  end

  assign loop_o = loop_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  logic result_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_seen_q <= 1'b0;
    end else if (comb2_valid_q) begin
      result_seen_q <= 1'b1;
    end
  end

`endif

  `TG_ASSERT_INIT(a_shift, Shift == 10)
  `TG_ASSERT_IMPL(a_emit_own_result, emit_i && result_seen_q, result_chan_q == emit_chan_i)
  `TG_ASSERT_ONEHOT0(a_one_stage, {comb2_valid_q, emit_i})
  `TG_ASSERT_KNOWN(a_valid_known, loop_o.valid)

endmodule
