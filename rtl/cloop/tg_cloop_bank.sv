// -----------------------------------------------------------------------------
// tg_cloop_bank.sv : rotating per-channel state bank
// -----------------------------------------------------------------------------

module tg_cloop_bank
  import tg_pkg::*;
#(
    parameter int unsigned             Width  = 8,
    parameter int unsigned             Depth  = NumChan,
    parameter int unsigned             GroupW = 64,
    parameter logic        [Width-1:0] Init   = '0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             advance_i,
    input  logic [Width-1:0] tail_i,
    output logic [Width-1:0] head_o
);

  `include "tg_assert.svh"

  localparam int unsigned Groups = (Width + GroupW - 1) / GroupW;

  // ===========================================================================
  // Shift strobes
  // ===========================================================================

  // The bank shifts in the cycle after advance_i. Each group of entry bits
  // takes its own copy of the strobe, kept apart by the flow, so no strobe
  // drives more than GroupW flip-flops.
  logic [Depth-1:0][Groups-1:0] shift_q;

  for (genvar k = 0; k < Depth; k++) begin : g_strobe
    for (genvar g = 0; g < Groups; g++) begin : g_copy
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          shift_q[k][g] <= 1'b0;
        end else begin
          shift_q[k][g] <= advance_i;
        end
      end
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic [Depth-1:0][Width-1:0] entry_q;
  logic [Depth-1:0][Width-1:0] entry_next;

  for (genvar k = 0; k < Depth; k++) begin : g_entry
    if (k == Depth - 1) begin : g_tail
      assign entry_next[k] = tail_i;
    end else begin : g_body
      assign entry_next[k] = entry_q[k+1];
    end

    for (genvar g = 0; g < Groups; g++) begin : g_group
      localparam int unsigned Lo = g * GroupW;
      localparam int unsigned Hi = (Lo + GroupW < Width) ? Lo + GroupW - 1 : Width - 1;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          entry_q[k][Hi:Lo] <= Init[Hi:Lo];
        end else if (shift_q[k][g]) begin
          entry_q[k][Hi:Lo] <= entry_next[k][Hi:Lo];
        end
      end
    end
  end

  assign head_o = entry_q[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_strobe_apart, !(advance_i && shift_q[0][0]))
  `TG_ASSERT_KNOWN(a_head_known, head_o)

endmodule
