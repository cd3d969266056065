// -----------------------------------------------------------------------------
// tg_rng_select.sv : registered one-hot channel and slot select
// -----------------------------------------------------------------------------

module tg_rng_select
  import tg_pkg::*;
#(
    parameter int unsigned NumSlot = NumTone,
    parameter int unsigned SlotW   = ToneW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             valid_i,
    input logic [ChanW-1:0] chan_i,
    input logic [SlotW-1:0] slot_i,

    output logic [NumChan*NumSlot-1:0] hot_o
);

  `include "tg_assert.svh"

  localparam int unsigned NumEntry = NumChan * NumSlot;

  logic [NumEntry-1:0] hot_q;

  // one instance per operand select, to split the load
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hot_q <= '0;
    end else begin
      for (int c = 0; c < NumChan; c++) begin
        for (int s = 0; s < NumSlot; s++) begin
          hot_q[c*NumSlot+s] <= valid_i && chan_i == ChanW'(c) && slot_i == SlotW'(s);
        end
      end
    end
  end

  assign hot_o = hot_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_INIT(a_slot_fits, NumSlot <= (1 << SlotW))
  `TG_ASSERT_ONEHOT0(a_one_hot, hot_q)
  `TG_ASSERT_NEXT(a_decoded, valid_i && 32'(slot_i) < NumSlot, $onehot(hot_q))

endmodule
