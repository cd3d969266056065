// -----------------------------------------------------------------------------
// tg_cloop_pick.sv : one-hot select with a select copy per bit group
// -----------------------------------------------------------------------------

module tg_cloop_pick #(
    parameter int unsigned Width  = 8,
    parameter int unsigned Ways   = 4,
    parameter int unsigned Copies = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  Ways-1:0][Width-1:0] term_i,
    input  logic [Copies-1:0][ Ways-1:0] sel_i,
    output logic [ Width-1:0]            pick_o
);

  `include "tg_assert.svh"

  localparam int unsigned GroupW = (Width + Copies - 1) / Copies;

  // ===========================================================================
  // Masks and AND-OR
  // ===========================================================================

  logic [Ways-1:0][Width-1:0] mask;
  logic [Ways-1:0][Width-1:0] part;

  for (genvar w = 0; w < Ways; w++) begin : g_way
    for (genvar g = 0; g < Copies; g++) begin : g_group
      localparam int unsigned Lo = g * GroupW;
      localparam int unsigned Hi = (Lo + GroupW < Width) ? Lo + GroupW - 1 : Width - 1;

      if (Lo < Width) begin : g_bits
        assign mask[w][Hi:Lo] = {(Hi - Lo + 1) {sel_i[g][w]}};
      end
    end

    if (w == 0) begin : g_first
      assign part[w] = term_i[w] & mask[w];
    end else begin : g_next
      assign part[w] = part[w-1] | (term_i[w] & mask[w]);
    end
  end

  assign pick_o = part[Ways-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_copies_equal, sel_i == {Copies{sel_i[0]}})

endmodule
