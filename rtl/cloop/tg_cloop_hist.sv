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
    input logic                    load_i,
    input logic                    pick_i,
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

  // pointer and count of the channel, then the position of its oldest entry
  logic [HistW-1:0] wptr_sel_q;
  logic [  HistW:0] count_sel_q;
  logic [HistW-1:0] oldest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_sel_q  <= '0;
      count_sel_q <= '0;
      oldest_q    <= '0;
    end else begin
      if (load_i) begin
        wptr_sel_q  <= wptr_q[chan_i];
        count_sel_q <= count_q[chan_i];
      end
      if (pick_i) begin
        oldest_q <= wptr_sel_q - count_sel_q[HistW-1:0];
      end
    end
  end

  assign freq_o  = freq_q[chan_i][oldest_q];
  assign rate_o  = rate_q[chan_i][oldest_q];
  assign count_o = count_sel_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar c = 0; c < NumChan; c++) begin : g_assert
    `TG_ASSERT(a_count_range, count_q[c] <= (HistW + 1)'(HistDepth))
  end

  `TG_ASSERT_NEXT(a_pick_after_load, load_i, pick_i)
  `TG_ASSERT_STABLE(a_chan_stable, !load_i, chan_i)

endmodule
