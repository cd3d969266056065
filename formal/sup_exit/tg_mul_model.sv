// -----------------------------------------------------------------------------
// tg_mul_model.sv : multiplier model for the formal harness
// -----------------------------------------------------------------------------

// Same ports and latency as the common multiplier, without its simulation
// assertions, which the formal front end does not read.
module tg_mul #(
    parameter int AW     = 18,
    parameter int BW     = 18,
    parameter int Stages = 2
) (
    input  logic                    clk_i,
    input  logic signed [   AW-1:0] a_i,
    input  logic signed [   BW-1:0] b_i,
    output logic signed [AW+BW-1:0] p_o
);

  logic signed [Stages-1:0][AW+BW-1:0] pipe_q;

  always_ff @(posedge clk_i) begin
    pipe_q[0] <= a_i * b_i;
    for (int s = 1; s < Stages; s++) begin
      pipe_q[s] <= pipe_q[s-1];
    end
  end

  assign p_o = pipe_q[Stages-1];

endmodule
