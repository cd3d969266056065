// -----------------------------------------------------------------------------
// tg_sup_fit_norm.sv : normalized measured powers and their sums
// -----------------------------------------------------------------------------

module tg_sup_fit_norm
  import tg_pkg::*;
#(
    parameter int unsigned NumPos = 2 * NumTone + 1,
    parameter int unsigned PowW   = 48,
    parameter int unsigned ValW   = 16,
    parameter int unsigned SumW   = 28,
    parameter int unsigned PosW   = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            clear_i,
    input logic            take_i,
    input logic            enabled_i,
    input logic [PosW-1:0] pos_i,
    input logic [PowW-1:0] pow_i,
    input logic [     5:0] lead_i,

    output logic [NumPos-1:0][ValW-1:0] w_o,
    output logic [  SumW-1:0]           w1_o,
    output logic [  SumW-1:0]           ww_o,
    output logic                        busy_o
);

  `include "tg_assert.svh"

  logic        [  ValW-1:0] wn_q;
  logic                     wn_valid_q;
  logic        [       1:0] wsq_valid_q;
  // the product of two Q0.16 values stays below 2^32
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [2*ValW+1:0] wsq;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                     wn_write_q;
  logic        [  PosW-1:0] wn_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wn_write_q  <= 1'b0;
      wn_valid_q  <= 1'b0;
      wsq_valid_q <= '0;
    end else begin
      wn_write_q  <= take_i;
      wn_valid_q  <= take_i && enabled_i;
      wsq_valid_q <= {wsq_valid_q[0], wn_valid_q};
    end
  end

  // normalized powers, taken one cycle after their position
  always_ff @(posedge clk_i) begin
    wn_q     <= ValW'((pow_i << (6'(PowW - 1) - lead_i)) >> (PowW - ValW));
    wn_pos_q <= pos_i;
    if (clear_i) begin
      w1_o <= '0;
      ww_o <= '0;
    end else begin
      if (wn_valid_q) begin
        w1_o <= w1_o + SumW'(wn_q);
      end
      if (wsq_valid_q[1]) begin
        ww_o <= ww_o + SumW'(wsq[2*ValW-1:8]);
      end
    end
  end

  for (genvar p = 0; p < NumPos; p++) begin : g_weight
    always_ff @(posedge clk_i) begin
      if (wn_write_q && wn_pos_q == PosW'(p)) begin
        w_o[p] <= wn_q;
      end
    end
  end

  tg_mul #(
      .AW    (ValW + 1),
      .BW    (ValW + 1),
      .Stages(2)
  ) u_wsq (
      .clk_i(clk_i),
      .a_i  ({1'b0, wn_q}),
      .b_i  ({1'b0, wn_q}),
      .p_o  (wsq)
  );

  assign busy_o = wsq_valid_q != '0;

  `TG_ASSERT(a_clear_idle, !(clear_i && take_i))

endmodule
