// -----------------------------------------------------------------------------
// tg_out.sv : record sources, arbiter, FIFO and stream output
// -----------------------------------------------------------------------------

module tg_out
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input out_cfg_t                 cfg_i,
    input rec_word_t                meas_rec_i,
    input soft_sym_t                soft_i,
    input event_t    [NumEvSrc-1:0] event_i,
    input logic      [   TimeW-1:0] time_i,

    output logic [WordW-1:0] axis_tdata_o,
    output logic             axis_tvalid_o,
    input  logic             axis_tready_i,
    output logic             axis_tlast_o,

    output out_status_t status_o,
    output logic        overflow_o
);

  `include "tg_assert.svh"

  logic [    NumSrc-1:0]            src_valid;
  logic [    NumSrc-1:0][ LenW-1:0] src_len;
  logic [    NumSrc-1:0][WordW-1:0] src_word;
  logic [    NumSrc-1:0]            src_pop;
  logic [      LenW-1:0]            index;
  logic                             meas_drop;
  logic                             sym_drop;
  logic [EventDropW-1:0]            event_drop;
  logic [  DropSumW-1:0]            staged_drops;

  logic [   RowPtrW-1:0]            free_rows;
  logic                             reserve;
  logic [      LenW-1:0]            reserve_rows;
  logic                             wvalid;
  logic [     WordW-1:0]            wdata;
  logic                             wlast;
  logic                             wready;
  logic [      SeqW-1:0]            sequence_next;
  logic [          31:0]            overflow_count;
  logic [    LevelW-1:0]            level;

  // ===========================================================================
  // Sources
  // ===========================================================================

  tg_out_meas u_meas (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(cfg_i.meas_enable),
      .rec_i   (meas_rec_i),
      .valid_o (src_valid[SrcMeas]),
      .len_o   (src_len[SrcMeas]),
      .index_i (index),
      .word_o  (src_word[SrcMeas]),
      .pop_i   (src_pop[SrcMeas]),
      .drop_o  (meas_drop)
  );

  tg_out_sym u_sym (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(cfg_i.symbol_enable),
      .soft_i  (soft_i),
      .time_i  (time_i),
      .valid_o (src_valid[SrcSym]),
      .len_o   (src_len[SrcSym]),
      .index_i (index),
      .word_o  (src_word[SrcSym]),
      .pop_i   (src_pop[SrcSym]),
      .drop_o  (sym_drop)
  );

  tg_out_event u_event (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(cfg_i.event_enable),
      .event_i (event_i),
      .time_i  (time_i),
      .valid_o (src_valid[SrcEvent]),
      .len_o   (src_len[SrcEvent]),
      .index_i (index),
      .word_o  (src_word[SrcEvent]),
      .pop_i   (src_pop[SrcEvent]),
      .drop_o  (event_drop)
  );

  assign staged_drops = DropSumW'(meas_drop) + DropSumW'(sym_drop) + DropSumW'(event_drop);

  // ===========================================================================
  // Arbiter
  // ===========================================================================

  tg_out_arb u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (src_valid),
      .len_i         (src_len),
      .word_i        (src_word),
      .index_o       (index),
      .pop_o         (src_pop),
      .staged_drops_i(staged_drops),
      .free_rows_i   (free_rows),
      .reserve_o     (reserve),
      .reserve_rows_o(reserve_rows),
      .wvalid_o      (wvalid),
      .wdata_o       (wdata),
      .wlast_o       (wlast),
      .wready_i      (wready),
      .sequence_o    (sequence_next),
      .overflow_o    (overflow_count),
      .drop_o        (overflow_o)
  );

  // ===========================================================================
  // FIFO and stream
  // ===========================================================================

  tg_out_fifo u_fifo (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reserve_i     (reserve),
      .reserve_rows_i(reserve_rows),
      .free_rows_o   (free_rows),
      .level_o       (level),
      .wvalid_i      (wvalid),
      .wdata_i       (wdata),
      .wlast_i       (wlast),
      .wready_o      (wready),
      .axis_tdata_o  (axis_tdata_o),
      .axis_tvalid_o (axis_tvalid_o),
      .axis_tready_i (axis_tready_i),
      .axis_tlast_o  (axis_tlast_o)
  );

  // out_status_t names a field after a keyword, so it is packed by position
  assign status_o.overflow   = overflow_count;
  assign status_o.next_seq   = sequence_next;
  assign status_o.fifo_words = level;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Each admitted record carries the previous record's number plus one plus
  // the drops counted between their admissions, taken from the written word.
  logic [LenW-1:0] check_pos_q;
  logic            check_seen_q;
  logic [SeqW-1:0] check_seq_q;
  logic [    31:0] check_base_q;
  logic [    31:0] check_admit_q;
  logic            seq_beat;
  logic [SeqW-1:0] seq_expected;

  assign seq_beat = wvalid && wready && (check_pos_q == LenW'(1));
  assign seq_expected = check_seen_q ?
      check_seq_q + SeqW'(1) + SeqW'(check_admit_q - check_base_q) : SeqW'(check_admit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_pos_q   <= '0;
      check_seen_q  <= 1'b0;
      check_seq_q   <= '0;
      check_base_q  <= '0;
      check_admit_q <= '0;
    end else begin
      if (wvalid && wready) begin
        check_pos_q <= wlast ? '0 : check_pos_q + LenW'(1);
      end
      if (reserve) begin
        check_admit_q <= overflow_count;
      end
      if (seq_beat) begin
        check_seen_q <= 1'b1;
        check_seq_q  <= SeqW'(wdata);
        check_base_q <= check_admit_q;
      end
    end
  end

  `TG_ASSERT_IMPL(a_sequence_gaps_counted, seq_beat, SeqW'(wdata) == seq_expected)
`endif

  `TG_ASSERT_KNOWN(a_overflow_known, overflow_o)
  `TG_ASSERT_IMPL(a_tvalid_low_in_reset, !rst_ni, !axis_tvalid_o, clk_i, 1'b1)

endmodule
