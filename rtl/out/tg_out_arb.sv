// -----------------------------------------------------------------------------
// tg_out_arb.sv : round-robin record arbiter and sequence numbers
// -----------------------------------------------------------------------------

module tg_out_arb
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [  NumSrc-1:0]            valid_i,
    input  logic [  NumSrc-1:0][ LenW-1:0] len_i,
    input  logic [  NumSrc-1:0][WordW-1:0] word_i,
    output logic [    LenW-1:0]            index_o,
    output logic [  NumSrc-1:0]            pop_o,
    input  logic [DropSumW-1:0]            staged_drops_i,

    input  logic [RowPtrW-1:0] free_rows_i,
    output logic               reserve_o,
    output logic [   LenW-1:0] reserve_rows_o,

    output logic             wvalid_o,
    output logic [WordW-1:0] wdata_o,
    output logic             wlast_o,
    input  logic             wready_i,

    output logic [SeqW-1:0] sequence_o,
    output logic [    31:0] overflow_o,
    output logic            drop_o
);

  `include "tg_assert.svh"

  logic            busy_q;
  logic [SrcW-1:0] src_q;
  logic [SrcW-1:0] last_src_q;
  logic [LenW-1:0] pos_q;
  logic [LenW-1:0] len_q;
  logic [SeqW-1:0] seq_word_q;
  logic [SeqW-1:0] seq_q;
  logic [    31:0] overflow_q;
  logic            drop_q;

  logic            grant_any;
  logic [SrcW-1:0] grant;
  logic [LenW-1:0] grant_len;
  logic [LenW-1:0] grant_rows;
  logic            admit;
  logic            fifo_drop;
  logic            beat;
  logic            record_done;

  // ===========================================================================
  // Round-robin choice
  // ===========================================================================

  always_comb begin
    grant_any = 1'b0;
    grant     = '0;
    for (int step = 1; step <= NumSrc; step++) begin
      logic [SrcW:0] candidate;
      candidate = (SrcW + 1)'(last_src_q) + (SrcW + 1)'(step);
      if (candidate >= (SrcW + 1)'(NumSrc)) begin
        candidate = candidate - (SrcW + 1)'(NumSrc);
      end
      if (!grant_any && valid_i[candidate[SrcW-1:0]]) begin
        grant_any = 1'b1;
        grant     = candidate[SrcW-1:0];
      end
    end
  end

  assign grant_len      = len_i[grant];
  assign grant_rows     = LenW'(((LenW + 1)'(grant_len) + (LenW + 1)'(1)) >> 1);

  // A record is taken only when idle, and either admitted whole or dropped
  // in the same cycle, so the FIFO never holds part of a record.
  assign admit          = !busy_q && grant_any && RowPtrW'(grant_rows) <= free_rows_i;
  assign fifo_drop      = !busy_q && grant_any && !admit;

  assign reserve_o      = admit;
  assign reserve_rows_o = grant_rows;

  // ===========================================================================
  // Word emission
  // ===========================================================================

  assign wvalid_o       = busy_q;
  assign wdata_o        = (pos_q == LenW'(1)) ? seq_word_q : word_i[src_q];
  assign wlast_o        = pos_q == len_q - LenW'(1);
  assign index_o        = (pos_q == '0) ? '0 : pos_q - LenW'(1);
  assign beat           = busy_q && wready_i;
  assign record_done    = beat && wlast_o;

  always_comb begin
    pop_o = '0;
    if (record_done) begin
      pop_o[src_q] = 1'b1;
    end
    if (fifo_drop) begin
      pop_o[grant] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      src_q      <= '0;
      last_src_q <= SrcW'(NumSrc - 1);
      pos_q      <= '0;
      len_q      <= '0;
      seq_word_q <= '0;
    end else begin
      if (admit) begin
        busy_q     <= 1'b1;
        src_q      <= grant;
        pos_q      <= '0;
        len_q      <= grant_len;
        seq_word_q <= seq_q;
      end else if (beat) begin
        pos_q <= pos_q + LenW'(1);
        if (wlast_o) begin
          busy_q <= 1'b0;
        end
      end
      if (!busy_q && grant_any) begin
        last_src_q <= grant;
      end
    end
  end

  // ===========================================================================
  // Sequence and overflow
  // ===========================================================================

  // Every record taken, admitted or dropped, uses one number, and so does
  // every record dropped at a staging buffer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q      <= '0;
      overflow_q <= '0;
      drop_q     <= 1'b0;
    end else begin
      seq_q      <= seq_q + SeqW'(!busy_q && grant_any) + SeqW'(staged_drops_i);
      overflow_q <= overflow_q + 32'(fifo_drop) + 32'(staged_drops_i);
      drop_q     <= fifo_drop || staged_drops_i != '0;
    end
  end

  assign sequence_o = seq_q;
  assign overflow_o = overflow_q;
  assign drop_o     = drop_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_ONEHOT0(a_one_pop, pop_o)
  `TG_ASSERT_IMPL(a_len_min, admit, grant_len >= LenW'(2))
  `TG_ASSERT_IMPL(a_len_stable, busy_q, len_i[src_q] == len_q)
  `TG_ASSERT_IMPL(a_source_holds, busy_q, valid_i[src_q])
  `TG_ASSERT_STABLE(a_wdata_stable, wvalid_o && !wready_i, wdata_o)
  `TG_COVER(c_fifo_drop, fifo_drop)

endmodule
