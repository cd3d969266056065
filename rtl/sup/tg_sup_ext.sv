// -----------------------------------------------------------------------------
// tg_sup_ext.sv : detection moved to the next loop tick
// -----------------------------------------------------------------------------

module tg_sup_ext
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    enable_i,
    input logic                    take_i,
    input logic                    start_i,
    // the estimate, its rate and its time only
    /* verilator lint_off UNUSEDSIGNAL */
    input acq_result_t             result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [TimeW-1:0] time_i,

    output logic                    busy_o,
    output logic                    done_o,
    output logic        [FreqW-1:0] freq_o,
    output logic signed [RateW-1:0] rate_o
);

  `include "tg_assert.svh"

  localparam int unsigned ExtW = 21;  // ticks since the estimate
  localparam int unsigned ExtLat = 4;  // extrapolation multiply


  // Estimate moved from t_ref to the next tick, freq + rate * n with
  // n = d + 1 for d = (time_i - t_ref) >> 10 whole ticks, or 2^19 when
  // d >= 2^19. The elapsed time is split at bit 29, so that its low part
  // feeds the product in the cycle of the result while the high part only
  // decides the limit. The sum is ready in the cycle ext_done is asserted.
  localparam int unsigned LowW = ExtW + 8;  // elapsed time below the limit
  localparam int unsigned HighW = TimeW - LowW;
  localparam int unsigned TickBits = LowW - 10;  // whole ticks below the limit
  localparam int unsigned TickHalfW = TickBits / 2;
  localparam int unsigned RateHalfW = RateW / 2;
  localparam int unsigned PartW = RateHalfW + TickBits + 1;  // low half product

  logic                       ext_busy_q;
  logic        [         2:0] ext_count_q;
  logic signed [   FreqW-1:0] ext_freq_q;
  logic signed [   RateW-1:0] ext_rate_q;
  logic                       ext_done;
  logic        [   FreqW-1:0] ext_sum_q;

  logic        [      LowW:0] since_low;
  logic        [   HighW-1:0] since_high;
  logic        [TickBits-1:0] since_ticks;

  assign since_low   = {1'b0, time_i[LowW-1:0]} - {1'b0, result_i.t_ref[LowW-1:0]};
  assign since_high  = time_i[TimeW-1:LowW] - result_i.t_ref[TimeW-1:LowW];
  assign since_ticks = since_low[LowW-1:10];
  assign ext_done    = ext_busy_q && ext_count_q == 3'(ExtLat);

  logic             borrow_q;
  logic [HighW-1:0] since_high_q;
  logic             limit_q;
  logic [FreqW-1:0] one_tick_q;
  logic [FreqW-1:0] limit_sum_q;

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      ext_freq_q   <= result_i.freq;
      ext_rate_q   <= result_i.rate;
      borrow_q     <= since_low[LowW];
      since_high_q <= since_high;
    end
  end

  always_ff @(posedge clk_i) begin
    limit_q     <= since_high_q != HighW'(borrow_q);
    one_tick_q  <= ext_freq_q + FreqW'(ext_rate_q);
    limit_sum_q <= ext_freq_q + (FreqW'(ext_rate_q) << TickBits);
  end

  // rate * d from four partial products
  logic signed [       RateHalfW-1:0] rate_high;
  logic signed [         RateHalfW:0] rate_low;
  logic signed [         TickHalfW:0] tick_low;
  logic signed [TickBits-TickHalfW:0] tick_high;

  assign rate_high = result_i.rate[RateW-1:RateHalfW];
  assign rate_low  = {1'b0, result_i.rate[RateHalfW-1:0]};
  assign tick_low  = {1'b0, since_ticks[TickHalfW-1:0]};
  assign tick_high = {1'b0, since_ticks[TickBits-1:TickHalfW]};

  logic signed [  RateHalfW+TickBits-TickHalfW:0] prod_hh;
  logic signed [           RateHalfW+TickHalfW:0] prod_hl;
  logic signed [RateHalfW+TickBits-TickHalfW+1:0] prod_lh;
  logic signed [         RateHalfW+TickHalfW+1:0] prod_ll;

  tg_mul #(
      .AW    (RateHalfW),
      .BW    (TickBits - TickHalfW + 1),
      .Stages(2)
  ) u_ext_hh (
      .clk_i(clk_i),
      .a_i  (rate_high),
      .b_i  (tick_high),
      .p_o  (prod_hh)
  );

  tg_mul #(
      .AW    (RateHalfW),
      .BW    (TickHalfW + 1),
      .Stages(2)
  ) u_ext_hl (
      .clk_i(clk_i),
      .a_i  (rate_high),
      .b_i  (tick_low),
      .p_o  (prod_hl)
  );

  tg_mul #(
      .AW    (RateHalfW + 1),
      .BW    (TickBits - TickHalfW + 1),
      .Stages(2)
  ) u_ext_lh (
      .clk_i(clk_i),
      .a_i  (rate_low),
      .b_i  (tick_high),
      .p_o  (prod_lh)
  );

  tg_mul #(
      .AW    (RateHalfW + 1),
      .BW    (TickHalfW + 1),
      .Stages(2)
  ) u_ext_ll (
      .clk_i(clk_i),
      .a_i  (rate_low),
      .b_i  (tick_low),
      .p_o  (prod_ll)
  );

  // Only the low FreqW bits of the product reach the word, so the upper
  // half product is added from bit RateHalfW on in FreqW - RateHalfW bits.
  localparam int unsigned UpperW = FreqW - RateHalfW;

  logic        [UpperW-1:0] part_high_q;
  logic signed [ PartW-1:0] part_low_q;
  logic        [ FreqW-1:0] rate_ticks_q;

  always_ff @(posedge clk_i) begin
    part_high_q  <= (UpperW'(prod_hh) << TickHalfW) + UpperW'(prod_hl);
    part_low_q   <= (PartW'(prod_lh) <<< TickHalfW) + PartW'(prod_ll);
    rate_ticks_q <= {part_high_q + UpperW'(part_low_q >>> RateHalfW), part_low_q[RateHalfW-1:0]};
    ext_sum_q    <= limit_q ? limit_sum_q : one_tick_q + rate_ticks_q;
  end

  // the count runs from the cycle after the start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_busy_q  <= 1'b0;
      ext_count_q <= '0;
    end else if (!enable_i) begin
      ext_busy_q  <= 1'b0;
      ext_count_q <= '0;
    end else if (start_i) begin
      ext_busy_q  <= 1'b1;
      ext_count_q <= '0;
    end else if (ext_done) begin
      ext_busy_q <= 1'b0;
    end else if (ext_busy_q) begin
      ext_count_q <= ext_count_q + 1'b1;
    end
  end

  assign busy_o = ext_busy_q;
  assign done_o = ext_done;
  assign freq_o = ext_sum_q;
  assign rate_o = ext_rate_q;

  `TG_ASSERT_INIT(a_count_width, ExtLat < 8)

endmodule
