// -----------------------------------------------------------------------------
// tg_out_event.sv : event queue with timestamps
// -----------------------------------------------------------------------------

module tg_out_event
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  enable_i,
    input event_t [NumEvSrc-1:0] event_i,
    input logic   [   TimeW-1:0] time_i,

    output logic                  valid_o,
    output logic [      LenW-1:0] len_o,
    input  logic [      LenW-1:0] index_i,
    output logic [     WordW-1:0] word_o,
    input  logic                  pop_i,
    output logic [EventDropW-1:0] drop_o
);

  `include "tg_assert.svh"

  localparam int unsigned AddrW = $clog2(EventDepth);
  localparam int unsigned PtrW = AddrW + 1;

  typedef struct packed {
    logic [SrcW-1:0]  source;
    logic [ChanW-1:0] chan;
    event_e           code;
    logic [15:0]      arg;
    logic [TimeW-1:0] stamp;
  } ev_entry_t;

  ev_entry_t                  queue_q  [EventDepth];
  logic      [      PtrW-1:0] wr_ptr_q;
  logic      [      PtrW-1:0] rd_ptr_q;
  logic      [      PtrW-1:0] free;
  logic      [      PtrW-1:0] offset   [  NumEvSrc];
  logic      [  NumEvSrc-1:0] push;
  logic      [      PtrW-1:0] pushed;
  logic      [EventDropW-1:0] dropped;
  ev_entry_t                  head;

  // ===========================================================================
  // Enqueue in source order
  // ===========================================================================

  assign free = PtrW'(EventDepth) - (wr_ptr_q - rd_ptr_q);

  always_comb begin
    pushed  = '0;
    dropped = '0;
    for (int s = 0; s < NumEvSrc; s++) begin
      offset[s] = pushed;
      push[s]   = 1'b0;
      if (event_i[s].valid && enable_i) begin
        if (pushed < free) begin
          push[s] = 1'b1;
          pushed  = pushed + PtrW'(1);
        end else begin
          dropped = dropped + EventDropW'(1);
        end
      end
    end
  end

  // The queue shifts toward entry 0 on a pop, so the head is always entry 0
  // and no read pointer selects among the entries.
  logic [PtrW-1:0] kept;

  assign kept = (wr_ptr_q - rd_ptr_q) - PtrW'(pop_i);

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < EventDepth; k++) begin
      if (pop_i && k < EventDepth - 1) begin
        queue_q[k] <= queue_q[k+1];
      end
      for (int s = 0; s < NumEvSrc; s++) begin
        if (push[s] && (kept + offset[s] == PtrW'(k))) begin
          queue_q[k] <= '{
              source: SrcW'(s),
              chan: event_i[s].chan,
              code: event_i[s].code,
              arg: event_i[s].arg,
              stamp: time_i
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + pushed;
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + PtrW'(1);
      end
    end
  end

  assign drop_o = dropped;

  // ===========================================================================
  // Record words
  // ===========================================================================

  assign head    = queue_q[0];
  assign valid_o = wr_ptr_q != rd_ptr_q;
  assign len_o   = LenW'(EventRecLen);

  // index 0 is the header, the sequence word is inserted by the arbiter
  always_comb begin
    case (index_i)
      LenW'(0):
      word_o = make_header(RecEvent, head.chan, LenW'(EventRecLen),
                           {6'd0, head.source, 4'd0, head.code});
      LenW'(1): word_o = head.stamp[31:0];
      LenW'(2): word_o = head.stamp[63:32];
      default: word_o = {16'd0, head.arg};
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(a_pop_valid, pop_i, valid_o)
  `TG_ASSERT(a_push_fits, pushed <= free)
  `TG_ASSERT(a_queue_bound, (wr_ptr_q - rd_ptr_q) <= PtrW'(EventDepth))
  `TG_COVER(c_event_drop, drop_o != '0)

endmodule
