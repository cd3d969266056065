// -----------------------------------------------------------------------------
// tg_out_meas.sv : measurement record staging buffer
// -----------------------------------------------------------------------------

module tg_out_meas
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      enable_i,
    input rec_word_t rec_i,

    output logic             valid_o,
    output logic [ LenW-1:0] len_o,
    input  logic [ LenW-1:0] index_i,
    output logic [WordW-1:0] word_o,
    input  logic             pop_i,
    output logic             drop_o
);

  `include "tg_assert.svh"

  localparam int unsigned AddrW = $clog2(MeasStageDepth);
  localparam int unsigned PtrW = AddrW + 1;
  localparam int unsigned CntW = $clog2(MeasStageDepth + 1);

  logic [WordW-1:0] mem_q       [MeasStageDepth];
  logic [ PtrW-1:0] wr_ptr_q;
  logic [ PtrW-1:0] rd_ptr_q;
  logic [ CntW-1:0] records_q;
  logic             in_record_q;
  logic             keep_q;

  logic             header;
  logic [ LenW-1:0] header_len;
  logic [ PtrW-1:0] used;
  logic [ PtrW-1:0] free;
  logic             accept;
  logic             keep;
  logic             write;
  logic             complete;
  logic [ LenW-1:0] head_len;
  logic             unused_chan;

  // the channel is carried in the header word
  assign unused_chan = ^rec_i.chan;

  // ===========================================================================
  // Input
  // ===========================================================================

  assign header      = rec_i.valid && !in_record_q;
  assign header_len  = rec_i.data[23:16];
  assign used        = wr_ptr_q - rd_ptr_q;
  assign free        = PtrW'(MeasStageDepth) - used;

  // The whole record must fit when its header arrives, so a record is either
  // staged complete or dropped complete.
  assign accept      = enable_i && (PtrW'(header_len) <= free + PtrW'(1));
  assign keep        = header ? accept : keep_q;
  assign write       = rec_i.valid && keep;
  assign complete    = write && rec_i.last;
  assign drop_o      = header && enable_i && !accept;

  always_ff @(posedge clk_i) begin
    if (write) begin
      mem_q[wr_ptr_q[AddrW-1:0]] <= rec_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_record_q <= 1'b0;
      keep_q      <= 1'b0;
      wr_ptr_q    <= '0;
    end else begin
      if (rec_i.valid) begin
        in_record_q <= !rec_i.last;
        keep_q      <= keep;
      end
      if (write) begin
        wr_ptr_q <= wr_ptr_q + PtrW'(1);
      end
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  // The head length is registered from the next read pointer. A header
  // written at that position in this cycle is taken from the input, because
  // a one-word record is complete in the cycle its header is stored and the
  // array still returns the old word.
  logic [PtrW-1:0] rd_ptr_next;
  logic [LenW-1:0] head_len_q;
  logic            head_bypass;

  assign rd_ptr_next = pop_i ? rd_ptr_q + PtrW'(head_len_q) - PtrW'(1) : rd_ptr_q;
  assign head_bypass = write && header && wr_ptr_q == rd_ptr_next;

  always_ff @(posedge clk_i) begin
    head_len_q <= head_bypass ? header_len : mem_q[rd_ptr_next[AddrW-1:0]][23:16];
  end

  assign head_len = head_len_q;
  assign valid_o  = records_q != '0;
  assign len_o    = head_len;
  assign word_o   = mem_q[AddrW'(rd_ptr_q + PtrW'(index_i))];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q  <= '0;
      records_q <= '0;
    end else begin
      rd_ptr_q  <= rd_ptr_next;
      records_q <= records_q + CntW'(complete) - CntW'(pop_i);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [LenW-1:0] words_q;
  logic [LenW-1:0] expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q  <= '0;
      expect_q <= '0;
    end else if (rec_i.valid) begin
      words_q  <= rec_i.last ? '0 : words_q + LenW'(1);
      expect_q <= header ? header_len : expect_q;
    end
  end

  `TG_ASSERT_IMPL(a_header_length, header,
                  header_len >= LenW'(2) && header_len <= LenW'(MeasMaxLen))
  `TG_ASSERT_IMPL(a_last_at_length, rec_i.valid && rec_i.last,
                  (header ? header_len : expect_q) == words_q + LenW'(2))
  `TG_ASSERT_IMPL(a_head_len, valid_o, head_len_q == mem_q[rd_ptr_q[AddrW-1:0]][23:16])
`endif

  `TG_ASSERT_IMPL(a_pop_valid, pop_i, valid_o)
  `TG_ASSERT(a_no_overrun, used <= PtrW'(MeasStageDepth))
  `TG_ASSERT_KNOWN(a_valid_known, rec_i.valid)

endmodule
