// -----------------------------------------------------------------------------
// tg_cloop_hist.sv : smoothed frequency and rate history ring
// -----------------------------------------------------------------------------

module tg_cloop_hist
  import tg_pkg::*;
  import tg_cloop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    load_i,
    input logic                    pick_i,
    input logic                    write_i,
    input logic                    clear_i,
    input logic                    advance_i,
    input logic signed [ IntW-1:0] freq_i,
    input logic signed [RateW-1:0] rate_i,

    output logic signed [ IntW-1:0] freq_o,
    output logic signed [RateW-1:0] rate_o,
    output logic        [  HistW:0] count_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Ring of the channel in service
  // ===========================================================================

  typedef struct packed {
    logic signed [IntW-1:0]  freq;
    logic signed [RateW-1:0] rate;
  } hist_entry_t;

  typedef struct packed {
    hist_entry_t [HistDepth-1:0] entry;
    logic [HistW-1:0]            wptr;
    logic [HistW:0]              count;
  } hist_ring_t;

  localparam int unsigned EntryW = $bits(hist_entry_t);

  // The rings rotate with the loop state, so the ring at the head of the bank
  // always belongs to the channel in service.
  hist_ring_t  head;
  hist_ring_t  tail;
  logic        write_q;
  logic        clear_q;
  hist_entry_t data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      clear_q <= 1'b0;
    end else if (advance_i) begin
      write_q <= write_i;
      clear_q <= clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      data_q <= '{freq: freq_i, rate: rate_i};
    end
  end

  always_comb begin
    tail = head;
    if (clear_q) begin
      tail.wptr  = '0;
      tail.count = '0;
    end else if (write_q) begin
      for (int e = 0; e < HistDepth; e++) begin
        if (head.wptr == HistW'(e)) begin
          tail.entry[e] = data_q;
        end
      end
      tail.wptr = head.wptr + 1'b1;
      if (head.count != (HistW + 1)'(HistDepth)) begin
        tail.count = head.count + 1'b1;
      end
    end
  end

  tg_cloop_bank #(
      .Width($bits(hist_ring_t)),
      .Depth(NumChan)
  ) u_bank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance_i),
      .tail_i   (tail),
      .head_o   (head)
  );

  // ===========================================================================
  // Oldest valid entry
  // ===========================================================================

  // The oldest position is held one-hot, a copy for each half of the entry.
  logic        [HistW-1:0]                oldest;
  logic        [  HistW:0]                count_sel_q;
  logic        [HistW-1:0]                wptr_sel_q;
  logic        [      1:0][HistDepth-1:0] oldest_sel_q;
  hist_entry_t                            oldest_entry;

  assign oldest = wptr_sel_q - count_sel_q[HistW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_sel_q  <= '0;
      count_sel_q <= '0;
    end else if (load_i) begin
      wptr_sel_q  <= head.wptr;
      count_sel_q <= head.count;
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_oldest_sel
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        oldest_sel_q[k] <= HistDepth'(1);
      end else if (pick_i) begin
        oldest_sel_q[k] <= HistDepth'(1) << oldest;
      end
    end
  end

  tg_cloop_pick #(
      .Width (EntryW),
      .Ways  (HistDepth),
      .Copies(2)
  ) u_oldest_pick (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .term_i(head.entry),
      .sel_i (oldest_sel_q),
      .pick_o(oldest_entry)
  );

  assign freq_o  = oldest_entry.freq;
  assign rate_o  = oldest_entry.rate;
  assign count_o = count_sel_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_count_range, head.count <= (HistW + 1)'(HistDepth))
  `TG_ASSERT(a_oldest_onehot, $onehot(oldest_sel_q[0]))
  `TG_ASSERT_NEXT(a_pick_after_load, load_i, pick_i)
  `TG_ASSERT_IMPL(a_write_at_advance, write_i || clear_i, advance_i)

endmodule
