// -----------------------------------------------------------------------------
// tg_front_agc.sv : block power detector and dB-domain AGC loop
// -----------------------------------------------------------------------------

module tg_front_agc
  import tg_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic signed [AdcW-1:0] sample_i,
    input  logic                   or_i,
    input  logic                   valid_i,
    input  front_cfg_t             cfg_i,
    output logic        [DacW-1:0] dac_o,
    output logic signed [    15:0] power_db_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int SquareW = 2 * AdcW;
  localparam int BlockMax = 20;
  localparam int CountW = BlockMax;
  localparam int SumW = 2 * (AdcW - 1) + 1 + BlockMax;  // up to 2^26 per sample
  localparam int OrCountW = BlockMax + 1;
  localparam int ErrW = 17;  // dB Q8.8 difference
  localparam int LsbConstW = 18;
  localparam int GainW = 9;
  localparam int StepW = 16;
  localparam int WordSumW = StepW + 1;

  localparam logic [4:0] Log2Min = 5'd8;
  localparam logic [4:0] Log2Max = 5'd20;

  localparam logic [DacW-1:0] DacMid = DacW'(1) << (DacW - 1);
  localparam logic [DacW-1:0] DacMax = '1;

  // 4/5 in Q0.16: one DAC LSB is 5/256 dB, the error is in 1/256 dB
  localparam logic signed [LsbConstW-1:0] LsbConst = 18'sd52429;

  // ===========================================================================
  // Squares
  // ===========================================================================

  logic signed [SquareW-1:0] square;

  tg_mul #(
      .AW    (AdcW),
      .BW    (AdcW),
      .Stages(2)
  ) u_square (
      .clk_i(clk_i),
      .a_i  (sample_i),
      .b_i  (sample_i),
      .p_o  (square)
  );

  logic [1:0] square_valid_q;
  logic [1:0] square_or_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= '0;
      square_or_q    <= '0;
    end else begin
      square_valid_q <= {square_valid_q[0], valid_i};
      square_or_q    <= {square_or_q[0], or_i};
    end
  end

  // ===========================================================================
  // Block accumulation
  // ===========================================================================

  logic [4:0] block_log2_cfg;

  always_comb begin
    if (cfg_i.agc_block_log2 < Log2Min) begin
      block_log2_cfg = Log2Min;
    end else if (cfg_i.agc_block_log2 > Log2Max) begin
      block_log2_cfg = Log2Max;
    end else begin
      block_log2_cfg = cfg_i.agc_block_log2;
    end
  end

  logic [CountW-1:0] count_q;
  logic [       4:0] block_log2_q;
  logic [CountW-1:0] block_last;
  logic              first;
  logic              last;
  logic              square_valid;
  logic              square_or;

  assign square_valid = square_valid_q[1];
  assign square_or    = square_or_q[1];
  assign first        = count_q == '0;
  assign block_last   = (CountW'(1) << block_log2_q) - CountW'(1);
  assign last         = count_q == block_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      block_log2_q <= Log2Min;
    end else if (square_valid) begin
      count_q <= last ? '0 : count_q + 1'b1;
      if (first) begin
        block_log2_q <= block_log2_cfg;
      end
    end
  end

  logic [    SumW-1:0] acc_q;
  logic [    SumW-1:0] acc_d;
  logic [OrCountW-1:0] or_count_q;
  logic [OrCountW-1:0] or_base;
  logic                or_over;

  assign acc_d = (first ? '0 : acc_q) + SumW'(unsigned'(square));
  assign or_base = first ? '0 : or_count_q;
  assign or_over = square_or ? or_base >= OrCountW'(cfg_i.agc_or_limit)
                             : or_base > OrCountW'(cfg_i.agc_or_limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q      <= '0;
      or_count_q <= '0;
    end else if (square_valid) begin
      acc_q      <= acc_d;
      or_count_q <= or_base + OrCountW'(square_or);
    end
  end

  logic [SumW-1:0] block_sum_q;
  logic [     4:0] block_sum_log2_q;
  logic            block_valid_q;
  logic            block_over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_valid_q <= 1'b0;
      block_over_q  <= 1'b0;
    end else begin
      block_valid_q <= square_valid && last;
      if (square_valid && last) begin
        block_over_q <= or_over;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (square_valid && last) begin
      block_sum_q      <= acc_d;
      block_sum_log2_q <= block_log2_q;
    end
  end

  // ===========================================================================
  // Power in dBFS
  // ===========================================================================

  logic power_valid;

  tg_front_log2 #(
      .SumW(SumW)
  ) u_log2 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (block_valid_q),
      .sum_i       (block_sum_q),
      .block_log2_i(block_sum_log2_q),
      .valid_o     (power_valid),
      .power_db_o  (power_db_o)
  );

  // ===========================================================================
  // Loop step
  // ===========================================================================

  // error, multiplier in, multiplier out, quarter LSB, multiplier in,
  // multiplier out, step, limited step
  localparam int PipeLen = 8;

  logic [PipeLen-1:0] step_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= '0;
    end else begin
      step_valid_q <= {step_valid_q[PipeLen-2:0], power_valid};
    end
  end

  logic signed [ErrW-1:0] err_q;

  always_ff @(posedge clk_i) begin
    err_q <= ErrW'(cfg_i.agc_target) - ErrW'(power_db_o);
  end

  logic signed [ErrW+LsbConstW-1:0] err_prod;

  tg_mul #(
      .AW    (ErrW),
      .BW    (LsbConstW),
      .Stages(2)
  ) u_err_mul (
      .clk_i(clk_i),
      .a_i  (err_q),
      .b_i  (LsbConst),
      .p_o  (err_prod)
  );

  // verilator lint_off UNUSEDSIGNAL
  // fraction bits only round, and the top bits are sign copies
  logic signed [ErrW+LsbConstW-1:0] err_round;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [          ErrW-1:0] quarter_q;

  assign err_round = err_prod + (ErrW + LsbConstW)'(1 << 15);

  always_ff @(posedge clk_i) begin
    quarter_q <= err_round[16+:ErrW];
  end

  logic signed [ErrW+GainW-1:0] step_prod;

  tg_mul #(
      .AW    (ErrW),
      .BW    (GainW),
      .Stages(2)
  ) u_gain_mul (
      .clk_i(clk_i),
      .a_i  (quarter_q),
      .b_i  ($signed({1'b0, cfg_i.agc_gain})),
      .p_o  (step_prod)
  );

  // verilator lint_off UNUSEDSIGNAL
  // fraction bits only round, and the top bits are sign copies
  logic signed [ErrW+GainW-1:0] step_round;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [     StepW-1:0] step_raw_q;

  assign step_round = step_prod + (ErrW + GainW)'(1 << 9);

  always_ff @(posedge clk_i) begin
    step_raw_q <= step_round[10+:StepW];
  end

  // step limit and overrange override
  logic signed [StepW-1:0] limit_pos;
  logic signed [StepW-1:0] limit_neg;
  logic signed [StepW-1:0] step_q;

  assign limit_pos = StepW'(cfg_i.agc_step_limit);
  assign limit_neg = -StepW'(cfg_i.agc_step_limit);

  always_ff @(posedge clk_i) begin
    if (block_over_q || step_raw_q < limit_neg) begin
      step_q <= limit_neg;
    end else if (step_raw_q > limit_pos) begin
      step_q <= limit_pos;
    end else begin
      step_q <= step_raw_q;
    end
  end

  // ===========================================================================
  // DAC word
  // ===========================================================================

  logic signed [WordSumW-1:0] word_sum;
  logic        [    DacW-1:0] word_q;

  assign word_sum = WordSumW'($signed({1'b0, word_q})) + WordSumW'(step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= DacMid;
    end else if (!cfg_i.agc_enable) begin
      word_q <= cfg_i.agc_manual;
    end else if (step_valid_q[PipeLen-1] && !cfg_i.agc_hold) begin
      if (word_sum < 0) begin
        word_q <= '0;
      end else if (word_sum > WordSumW'(DacMax)) begin
        word_q <= DacMax;
      end else begin
        word_q <= word_sum[DacW-1:0];
      end
    end
  end

  assign dac_o = word_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(a_dac_known, dac_o)
  `TG_ASSERT_KNOWN(a_block_known, block_valid_q)
  `TG_ASSERT(a_block_log2_range, block_log2_q >= Log2Min && block_log2_q <= Log2Max)
  `TG_ASSERT_IMPL(a_count_in_block, square_valid, count_q <= block_last)
  `TG_ASSERT_IMPL(
      a_quarter_range, step_valid_q[2],
      err_round[ErrW+LsbConstW-1:16+ErrW-1] == '0 || err_round[ErrW+LsbConstW-1:16+ErrW-1] == '1)
  `TG_ASSERT_IMPL(
      a_step_range, step_valid_q[5],
      step_round[ErrW+GainW-1:10+StepW-1] == '0 || step_round[ErrW+GainW-1:10+StepW-1] == '1)
  // the limit step_q was clipped to, which a later write can change
  `TG_ASSERT_IMPL(a_step_limited, step_valid_q[PipeLen-1], step_q <= $past(limit_pos)
                  && step_q >= $past(limit_neg))

endmodule
