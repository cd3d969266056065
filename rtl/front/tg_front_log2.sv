// -----------------------------------------------------------------------------
// tg_front_log2.sv : block power sum to dBFS
// -----------------------------------------------------------------------------

module tg_front_log2 #(
    parameter int SumW = 47
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic        [SumW-1:0] sum_i,
    input  logic        [     4:0] block_log2_i,
    output logic                   valid_o,
    output logic signed [    15:0] power_db_o     // dBFS Q8.8
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int LeadW = $clog2(SumW);
  localparam int ExpW = 7;  // log2 integer part, signed
  localparam int FracIdxW = 6;
  localparam int FracW = 10;
  localparam int LogW = ExpW + FracW;
  localparam int DbConstW = 17;
  localparam int ProdW = LogW + DbConstW;
  localparam int DbShift = 15;
  localparam int FullScaleLog2 = 26;  // 0 dBFS is a mean square of 8192^2

  // 2^15 * 256 * 10 log10(2) / 1024
  localparam logic signed [DbConstW-1:0] DbConst = 17'sd24660;

  localparam logic signed [ProdW-1:0] Round = ProdW'(1) <<< (DbShift - 1);

  // round(1024 * log2(1 + (2i + 1) / 128))
  localparam logic [FracW-1:0] FracTable[2**FracIdxW] = '{
      10'd11,
      10'd34,
      10'd57,
      10'd79,
      10'd100,
      10'd122,
      10'd143,
      10'd164,
      10'd184,
      10'd204,
      10'd224,
      10'd244,
      10'd264,
      10'd283,
      10'd302,
      10'd320,
      10'd339,
      10'd357,
      10'd375,
      10'd393,
      10'd411,
      10'd428,
      10'd445,
      10'd462,
      10'd479,
      10'd495,
      10'd512,
      10'd528,
      10'd544,
      10'd560,
      10'd576,
      10'd591,
      10'd607,
      10'd622,
      10'd637,
      10'd652,
      10'd667,
      10'd681,
      10'd696,
      10'd710,
      10'd724,
      10'd738,
      10'd752,
      10'd766,
      10'd780,
      10'd793,
      10'd807,
      10'd820,
      10'd833,
      10'd846,
      10'd859,
      10'd872,
      10'd885,
      10'd898,
      10'd910,
      10'd922,
      10'd935,
      10'd947,
      10'd959,
      10'd971,
      10'd983,
      10'd995,
      10'd1007,
      10'd1018
  };

  // ===========================================================================
  // Valid pipe
  // ===========================================================================

  // leading one, normalize, table, multiplier in, multiplier out
  localparam int PipeLen = 5;

  logic [PipeLen-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      valid_o <= 1'b0;
    end else begin
      valid_q <= {valid_q[PipeLen-2:0], valid_i};
      valid_o <= valid_q[PipeLen-1];
    end
  end

  // ===========================================================================
  // Stage 1: leading one
  // ===========================================================================

  logic [LeadW-1:0] lead;

  always_comb begin
    lead = '0;
    for (int b = 0; b < SumW; b++) begin
      if (sum_i[b]) begin
        lead = LeadW'(b);
      end
    end
  end

  logic        [ SumW-1:0] sum_q;
  logic        [LeadW-1:0] lead_q;
  logic                    zero_q;
  logic signed [ ExpW-1:0] exp_base_q;

  always_ff @(posedge clk_i) begin
    sum_q      <= sum_i;
    lead_q     <= lead;
    zero_q     <= sum_i == '0;
    exp_base_q <= -ExpW'(block_log2_i) - ExpW'(FullScaleLog2);
  end

  // ===========================================================================
  // Stage 2: normalize and exponent
  // ===========================================================================

  // verilator lint_off UNUSEDSIGNAL
  // only the bits below the leading one index the table
  logic [SumW-1:0] normalized;
  // verilator lint_on UNUSEDSIGNAL

  assign normalized = sum_q << (LeadW'(SumW - 1) - lead_q);

  logic        [FracIdxW-1:0] frac_idx_q;
  logic signed [    ExpW-1:0] exp_q;
  logic                       zero2_q;

  always_ff @(posedge clk_i) begin
    frac_idx_q <= normalized[SumW-2-:FracIdxW];
    exp_q      <= exp_base_q + ExpW'(lead_q);
    zero2_q    <= zero_q;
  end

  // ===========================================================================
  // Stage 3: fractional table
  // ===========================================================================

  logic signed [LogW-1:0] log_q;
  logic                   zero3_q;

  always_ff @(posedge clk_i) begin
    log_q   <= {exp_q, FracTable[frac_idx_q]};
    zero3_q <= zero2_q;
  end

  // ===========================================================================
  // Stages 4 and 5: scale to dB
  // ===========================================================================

  logic signed [ProdW-1:0] db_prod;

  tg_mul #(
      .AW    (LogW),
      .BW    (DbConstW),
      .Stages(2)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  (log_q),
      .b_i  (DbConst),
      .p_o  (db_prod)
  );

  logic [1:0] zero_pipe_q;

  always_ff @(posedge clk_i) begin
    zero_pipe_q <= {zero_pipe_q[0], zero3_q};
  end

  // ===========================================================================
  // Stage 6: round and saturate
  // ===========================================================================

  localparam logic signed [15:0] DbMin = 16'sh8000;
  localparam logic signed [15:0] DbMax = 16'sh7fff;

  // verilator lint_off UNUSEDSIGNAL
  // fraction bits only round
  logic signed [        ProdW-1:0] db_sum;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [ProdW-DbShift-1:0] db_full;
  logic                            db_low;
  logic                            db_high;

  assign db_sum  = db_prod + Round;
  assign db_full = db_sum[ProdW-1:DbShift];
  assign db_low  = db_full < (ProdW - DbShift)'(DbMin);
  assign db_high = db_full > (ProdW - DbShift)'(DbMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_db_o <= DbMin;
    end else if (valid_q[PipeLen-1]) begin
      if (zero_pipe_q[1] || db_low) begin
        power_db_o <= DbMin;
      end else if (db_high) begin
        power_db_o <= DbMax;
      end else begin
        power_db_o <= db_full[15:0];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_INIT(a_sum_width, SumW <= 2 ** LeadW && SumW >= FracIdxW + 2)

  `TG_ASSERT_KNOWN(a_valid_known, valid_o)
  `TG_ASSERT_IMPL(a_power_known, valid_o, !$isunknown(power_db_o))
  `TG_ASSERT_IMPL(a_block_range, valid_i, block_log2_i >= 5'd8 && block_log2_i <= 5'd20)

endmodule
