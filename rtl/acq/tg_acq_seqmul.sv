// -----------------------------------------------------------------------------
// tg_acq_seqmul.sv : shift-add multiplier, signed by unsigned
// -----------------------------------------------------------------------------

module tg_acq_seqmul #(
    parameter int unsigned AW = 39,
    parameter int unsigned BW = 38
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    start_i,
    input  logic signed [   AW-1:0] a_i,
    input  logic        [   BW-1:0] b_i,
    output logic                    done_o,
    output logic signed [AW+BW-1:0] product_o
);

  `include "tg_assert.svh"

  localparam int unsigned CountW = $clog2(BW + 1);

  logic                     busy_q;
  logic                     done_q;
  logic        [CountW-1:0] count_q;
  logic signed [    AW-1:0] a_q;
  logic signed [      AW:0] high_q;
  logic        [    BW-1:0] low_q;
  logic signed [      AW:0] sum;

  assign sum = high_q + (low_q[0] ? (AW + 1)'(a_q) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q  <= 1'b1;
        count_q <= '0;
      end else if (busy_q) begin
        count_q <= count_q + 1'b1;
        if (count_q == CountW'(BW - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      a_q    <= a_i;
      high_q <= '0;
      low_q  <= b_i;
    end else if (busy_q) begin
      high_q <= sum >>> 1;
      low_q  <= {sum[0], low_q[BW-1:1]};
    end
  end

  assign done_o    = done_q;
  assign product_o = (AW + BW)'({high_q, low_q});

  `TG_ASSERT_IMPL(StartWhenIdle_A, start_i, !busy_q)

endmodule
