// -----------------------------------------------------------------------------
// tg_out_pkg.sv : record output sizes and source numbering
// -----------------------------------------------------------------------------

package tg_out_pkg;

  import tg_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LenW = 8;  // header length field
  localparam int unsigned MeasMaxLen = 32;  // words, sequence included
  localparam int unsigned MeasStageDepth = 128;  // staging words
  localparam int unsigned SymPerRec = 32;
  localparam int unsigned SymWords = SymPerRec * SoftW / WordW;
  localparam int unsigned NumPacker = 2 * NumChan;
  localparam int unsigned SymQueueDepth = NumPacker;
  localparam int unsigned EventDepth = 16;

  localparam int unsigned SymRecLen = 4 + SymWords;  // 12
  localparam int unsigned EventRecLen = 5;

  localparam int unsigned FifoDepth = 2048;
  localparam int unsigned RowW = 2 * WordW;
  localparam int unsigned RowAddrW = $clog2(FifoDepth);
  localparam int unsigned RowPtrW = RowAddrW + 1;
  localparam int unsigned OutBufDepth = 8;
  localparam int unsigned LevelW = 12;  // FIFO level, 0 to 2048 rows
  localparam int unsigned EventDropW = 2;  // up to three events per cycle
  localparam int unsigned DropSumW = 3;

  // ===========================================================================
  // Sources, in round-robin order
  // ===========================================================================

  localparam int unsigned SrcMeas = 0;
  localparam int unsigned SrcSym = 1;
  localparam int unsigned SrcEvent = 2;
  localparam int unsigned NumSrc = 3;
  localparam int unsigned SrcW = 2;

  // ===========================================================================
  // Header
  // ===========================================================================

  function automatic logic [WordW-1:0] make_header(rec_type_e rtype, logic [ChanW-1:0] chan,
                                                   logic [LenW-1:0] length, logic [15:0] info);
    rec_header_t header;
    header.rtype    = rtype;
    header.chan     = chan;
    header.reserved = '0;
    header.length   = length;
    header.info     = info;
    return header;
  endfunction

endpackage
