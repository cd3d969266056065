// -----------------------------------------------------------------------------
// tg_sup_pair.sv : two enabled tones of largest peak index
// -----------------------------------------------------------------------------

module tg_sup_pair
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumTone-1:0]       enable_i,
    input logic [NumTone-1:0][15:0] index_i,

    output logic       valid_o,
    output logic [2:0] first_o,
    output logic [2:0] second_o
);

  `include "tg_assert.svh"

  // rank of each tone, the number of enabled tones ahead of it
  logic [NumTone-1:0][2:0] rank;

  always_comb begin
    for (int t = 0; t < NumTone; t++) begin
      rank[t] = '0;
      for (int u = 0; u < NumTone; u++) begin
        if (u != t && enable_i[u] &&
            (index_i[u] > index_i[t] || (index_i[u] == index_i[t] && u < t))) begin
          rank[t] = rank[t] + 1'b1;
        end
      end
    end
  end

  // the lower tone number goes first
  logic [1:0]      found;
  logic [1:0][2:0] tone;

  always_comb begin
    found = '0;
    tone  = '0;
    for (int t = 0; t < NumTone; t++) begin
      if (enable_i[t] && rank[t] < 3'd2) begin
        if (!found[0]) begin
          found[0] = 1'b1;
          tone[0]  = 3'(t);
        end else begin
          found[1] = 1'b1;
          tone[1]  = 3'(t);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o  <= 1'b0;
      first_o  <= '0;
      second_o <= '0;
    end else begin
      valid_o  <= found[1];
      first_o  <= tone[0];
      second_o <= tone[1];
    end
  end

  `TG_ASSERT(a_pair_ordered, !valid_o || first_o < second_o)

endmodule
