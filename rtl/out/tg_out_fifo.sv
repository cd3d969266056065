// -----------------------------------------------------------------------------
// tg_out_fifo.sv : record FIFO in SRAM and AXI4-Stream master
// -----------------------------------------------------------------------------

module tg_out_fifo
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               reserve_i,
    input  logic [   LenW-1:0] reserve_rows_i,
    output logic [RowPtrW-1:0] free_rows_o,
    output logic [ LevelW-1:0] level_o,

    input  logic             wvalid_i,
    input  logic [WordW-1:0] wdata_i,
    input  logic             wlast_i,
    output logic             wready_o,

    output logic [WordW-1:0] axis_tdata_o,
    output logic             axis_tvalid_o,
    input  logic             axis_tready_i,
    output logic             axis_tlast_o
);

  `include "tg_assert.svh"

  localparam int unsigned RowBufDepth = 2;
  localparam int unsigned RowCntW = $clog2(RowBufDepth + 1);
  localparam int unsigned BufAddrW = $clog2(OutBufDepth);
  localparam int unsigned BufPtrW = BufAddrW + 1;

  // ===========================================================================
  // Row packing
  // ===========================================================================

  // Every record starts in the low half of a row. A record with an odd
  // length leaves the high half of its last row unused.

  logic               half_q;
  logic [  WordW-1:0] low_q;
  logic               row_done;
  logic [   RowW-1:0] row;
  logic [   RowW-1:0] row_buf_q   [RowBufDepth];
  logic               row_wr_q;
  logic               row_rd_q;
  logic [RowCntW-1:0] row_count_q;
  logic               row_pop;

  assign wready_o = row_count_q < RowCntW'(RowBufDepth);
  assign row_done = wvalid_i && wready_o && (half_q || wlast_i);
  assign row      = half_q ? {wdata_i, low_q} : {{WordW{1'b0}}, wdata_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
    end else if (wvalid_i && wready_o) begin
      half_q <= !half_q && !wlast_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wvalid_i && wready_o && !half_q) begin
      low_q <= wdata_i;
    end
    if (row_done) begin
      row_buf_q[row_wr_q] <= row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_wr_q    <= 1'b0;
      row_rd_q    <= 1'b0;
      row_count_q <= '0;
    end else begin
      if (row_done) begin
        row_wr_q <= !row_wr_q;
      end
      if (row_pop) begin
        row_rd_q <= !row_rd_q;
      end
      row_count_q <= row_count_q + RowCntW'(row_done) - RowCntW'(row_pop);
    end
  end

  // ===========================================================================
  // SRAM port schedule
  // ===========================================================================

  // A row waiting to be written takes the port every other cycle, which is
  // one word per cycle from the arbiter. Every other cycle reads, so odd
  // records, whose last row holds one word, still stream one word per cycle.

  logic                  write_slot_q;
  logic [   RowPtrW-1:0] wr_ptr_q;
  logic [   RowPtrW-1:0] rd_ptr_q;
  logic [   RowPtrW-1:0] reserve_ptr_q;
  logic                  ram_req;
  logic                  ram_we;
  logic [  RowAddrW-1:0] ram_addr;
  logic [      RowW-1:0] ram_rdata;
  logic                  read_issue;
  logic [RamReadLat-1:0] read_pipe_q;
  logic [   BufPtrW-1:0] buf_count_q;
  logic [   BufPtrW+1:0] committed;

  assign row_pop = write_slot_q && row_count_q != '0;
  assign committed  = (BufPtrW+2)'(buf_count_q)
                    + (BufPtrW+2)'(2 * (32'(read_pipe_q[0]) + 32'(read_pipe_q[1])));
  assign read_issue = !row_pop && rd_ptr_q != wr_ptr_q
                   && committed + (BufPtrW+2)'(2) <= (BufPtrW+2)'(OutBufDepth);

  assign ram_req = row_pop || read_issue;
  assign ram_we = row_pop;
  assign ram_addr = row_pop ? wr_ptr_q[RowAddrW-1:0] : rd_ptr_q[RowAddrW-1:0];

  tg_ram_sp #(
      .Depth(FifoDepth),
      .Width(RowW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(row_buf_q[row_rd_q]),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q  <= 1'b0;
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      reserve_ptr_q <= '0;
      read_pipe_q   <= '0;
    end else begin
      write_slot_q <= !write_slot_q;
      if (row_pop) begin
        wr_ptr_q <= wr_ptr_q + RowPtrW'(1);
      end
      if (read_issue) begin
        rd_ptr_q <= rd_ptr_q + RowPtrW'(1);
      end
      if (reserve_i) begin
        reserve_ptr_q <= reserve_ptr_q + RowPtrW'(reserve_rows_i);
      end
      read_pipe_q <= {read_pipe_q[0], read_issue};
    end
  end

  assign free_rows_o = RowPtrW'(FifoDepth) - (reserve_ptr_q - rd_ptr_q);
  assign level_o     = LevelW'(reserve_ptr_q - rd_ptr_q);

  // ===========================================================================
  // Record framing on the read side
  // ===========================================================================

  logic             row_valid;
  logic [WordW-1:0] row_low;
  logic [WordW-1:0] row_high;
  logic [ LenW-1:0] remain_q;
  logic [ LenW-1:0] remain_low;
  logic [ LenW-1:0] remain_high;
  logic             last_low;
  logic             push_high;
  logic             last_high;

  assign row_valid = read_pipe_q[RamReadLat-1];
  assign row_low   = ram_rdata[WordW-1:0];
  assign row_high  = ram_rdata[RowW-1:WordW];

  // the low word opens a record when nothing remains of the previous one
  assign remain_low  = (remain_q == '0) ? row_low[23:16] : remain_q;
  assign last_low    = remain_low == LenW'(1);
  assign remain_high = remain_low - LenW'(1);
  assign push_high   = remain_high != '0;
  assign last_high   = remain_high == LenW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q <= '0;
    end else if (row_valid) begin
      remain_q <= push_high ? remain_high - LenW'(1) : '0;
    end
  end

  // ===========================================================================
  // Output buffer and AXI4-Stream register
  // ===========================================================================

  logic [    WordW:0] buf_q    [OutBufDepth];
  logic [BufPtrW-1:0] buf_wr_q;
  logic [BufPtrW-1:0] buf_rd_q;
  logic [BufPtrW-1:0] buf_push;
  logic               buf_pop;
  logic               tvalid_q;
  logic [  WordW-1:0] tdata_q;
  logic               tlast_q;

  assign buf_push = row_valid ? ((push_high) ? BufPtrW'(2) : BufPtrW'(1)) : '0;
  assign buf_pop  = buf_count_q != '0 && (!tvalid_q || axis_tready_i);

  always_ff @(posedge clk_i) begin
    if (row_valid) begin
      buf_q[buf_wr_q[BufAddrW-1:0]] <= {last_low, row_low};
      if (push_high) begin
        buf_q[BufAddrW'(buf_wr_q+BufPtrW'(1))] <= {last_high, row_high};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_wr_q    <= '0;
      buf_rd_q    <= '0;
      buf_count_q <= '0;
      tvalid_q    <= 1'b0;
      tlast_q     <= 1'b0;
    end else begin
      buf_wr_q    <= buf_wr_q + buf_push;
      buf_rd_q    <= buf_rd_q + BufPtrW'(buf_pop);
      buf_count_q <= buf_count_q + buf_push - BufPtrW'(buf_pop);
      if (buf_pop) begin
        tvalid_q <= 1'b1;
        tlast_q  <= buf_q[buf_rd_q[BufAddrW-1:0]][WordW];
      end else if (axis_tready_i) begin
        tvalid_q <= 1'b0;
        tlast_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_pop) begin
      tdata_q <= buf_q[buf_rd_q[BufAddrW-1:0]][WordW-1:0];
    end
  end

  assign axis_tvalid_o = tvalid_q;
  assign axis_tdata_o  = tdata_q;
  assign axis_tlast_o  = tlast_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_no_overflow, (wr_ptr_q - rd_ptr_q) <= RowPtrW'(FifoDepth))
  `TG_ASSERT(a_written_reserved, (reserve_ptr_q - wr_ptr_q) <= RowPtrW'(FifoDepth))
  `TG_ASSERT_IMPL(a_no_underflow, read_issue, wr_ptr_q != rd_ptr_q)
  `TG_ASSERT_IMPL(a_reserve_fits, reserve_i, RowPtrW'(reserve_rows_i) <= free_rows_o)
  `TG_ASSERT(a_buffer_bound, buf_count_q <= BufPtrW'(OutBufDepth))
  `TG_ASSERT(a_row_buffer_bound, row_count_q <= RowCntW'(RowBufDepth))
  `TG_ASSERT_NEXT(a_tvalid_held, axis_tvalid_o && !axis_tready_i, axis_tvalid_o)
  `TG_ASSERT_NEXT(a_tdata_held, axis_tvalid_o && !axis_tready_i, $stable(axis_tdata_o))
  `TG_ASSERT_NEXT(a_tlast_held, axis_tvalid_o && !axis_tready_i, $stable(axis_tlast_o))
  `TG_ASSERT_IMPL(a_header_length, row_valid && remain_q == '0, row_low[23:16] >= LenW'(2))
  `TG_ASSERT_KNOWN(a_tvalid_known, axis_tvalid_o)

`ifndef SYNTHESIS
  // order: every record leaves with a sequence number above the last one
  logic [LenW-1:0] out_beat_q;
  logic [SeqW-1:0] out_seq_q;
  logic            out_seen_q;
  logic            seq_beat;

  assign seq_beat = axis_tvalid_o && axis_tready_i && out_beat_q == LenW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_beat_q <= '0;
      out_seq_q  <= '0;
      out_seen_q <= 1'b0;
    end else if (axis_tvalid_o && axis_tready_i) begin
      out_beat_q <= axis_tlast_o ? '0 : out_beat_q + LenW'(1);
      if (seq_beat) begin
        out_seq_q  <= axis_tdata_o;
        out_seen_q <= 1'b1;
      end
    end
  end

  `TG_ASSERT_IMPL(a_sequence_order, seq_beat && out_seen_q,
                  (axis_tdata_o - out_seq_q) != '0 && (axis_tdata_o - out_seq_q) < 32'h8000_0000)
`endif

endmodule
