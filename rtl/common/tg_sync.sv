// -----------------------------------------------------------------------------
// tg_sync.sv : multi-stage flop synchronizer
// -----------------------------------------------------------------------------

module tg_sync #(
    parameter int unsigned Width  = 1,
    parameter int unsigned Stages = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  `include "tg_assert.svh"

  logic [Stages-1:0][Width-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], d_i};
    end
  end

  assign q_o = stage_q[Stages-1];

  `TG_ASSERT_INIT(a_two_stages, Stages >= 2)
  `TG_ASSERT_KNOWN(a_q_known, q_o)

endmodule
