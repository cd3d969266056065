// -----------------------------------------------------------------------------
// tg_sup_fit_norm.sv : floor-free position powers, scaled
// -----------------------------------------------------------------------------

module tg_sup_fit_norm #(
    parameter int unsigned PowW = 48,
    parameter int unsigned XW   = 18
) (
    input logic [PowW-1:0] pow_i,
    input logic [PowW+1:0] floor_i,
    input logic [     5:0] lead_i,

    output logic [PowW:0] magnitude_o,
    output logic [XW-1:0] x_o
);

  `include "tg_assert.svh"

  // x = w - F, scaled so that the largest magnitude has its leading one at
  // bit XW - 2
  localparam int unsigned DiffW = PowW + 2;

  logic signed [DiffW-1:0] diff;
  // only the low bits of the scaled difference are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [DiffW-1:0] scaled;
  /* verilator lint_on UNUSEDSIGNAL */

  assign diff        = $signed({2'b00, pow_i}) - $signed(floor_i);
  assign magnitude_o = diff < 0 ? (PowW + 1)'(-diff) : (PowW + 1)'(diff);

  always_comb begin
    if (lead_i >= 6'(XW - 2)) begin
      scaled = diff >>> (lead_i - 6'(XW - 2));
    end else begin
      scaled = diff <<< (6'(XW - 2) - lead_i);
    end
  end

  assign x_o = scaled[XW-1:0];

  `TG_ASSERT_INIT(a_x_width, XW <= 34)

endmodule
