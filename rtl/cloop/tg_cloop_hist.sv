// -----------------------------------------------------------------------------
// tg_cloop_hist.sv : smoothed frequency and rate history ring
// -----------------------------------------------------------------------------

module tg_cloop_hist
  import tg_pkg::*;
  import tg_cloop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [ChanW-1:0] chan_i,
    input logic                    write_i,
    input logic                    clear_i,
    input logic signed [ IntW-1:0] freq_i,
    input logic signed [RateW-1:0] rate_i,

    output logic signed [ IntW-1:0] freq_o,
    output logic signed [RateW-1:0] rate_o,
    output logic        [  HistW:0] count_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Ring per channel
  // ===========================================================================

  logic [NumChan-1:0][HistDepth-1:0][ IntW-1:0] freq_q;
  logic [NumChan-1:0][HistDepth-1:0][RateW-1:0] rate_q;
  logic [NumChan-1:0][    HistW-1:0]            wptr_q;
  logic [NumChan-1:0][      HistW:0]            count_q;

  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    logic chan_we;

    assign chan_we = chan_i == ChanW'(c);

    for (genvar e = 0; e < HistDepth; e++) begin : g_entry
      always_ff @(posedge clk_i) begin
        if (chan_we && write_i && !clear_i && wptr_q[c] == HistW'(e)) begin
          freq_q[c][e] <= freq_i;
          rate_q[c][e] <= rate_i;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wptr_q[c]  <= '0;
        count_q[c] <= '0;
      end else if (chan_we && clear_i) begin
        wptr_q[c]  <= '0;
        count_q[c] <= '0;
      end else if (chan_we && write_i) begin
        wptr_q[c] <= wptr_q[c] + 1'b1;
        if (count_q[c] != (HistW + 1)'(HistDepth)) begin
          count_q[c] <= count_q[c] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Oldest valid entry
  // ===========================================================================

  logic [HistW-1:0] oldest;

  assign oldest  = wptr_q[chan_i] - count_q[chan_i][HistW-1:0];
  assign freq_o  = freq_q[chan_i][oldest];
  assign rate_o  = rate_q[chan_i][oldest];
  assign count_o = count_q[chan_i];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar c = 0; c < NumChan; c++) begin : g_assert
    `TG_ASSERT(a_count_range, count_q[c] <= (HistW + 1)'(HistDepth))
  end

endmodule
