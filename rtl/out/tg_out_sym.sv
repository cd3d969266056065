// -----------------------------------------------------------------------------
// tg_out_sym.sv : soft-symbol packers and record queue
// -----------------------------------------------------------------------------

module tg_out_sym
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  enable_i,
    input soft_sym_t             soft_i,
    input logic      [TimeW-1:0] time_i,

    output logic             valid_o,
    output logic [ LenW-1:0] len_o,
    input  logic [ LenW-1:0] index_i,
    output logic [WordW-1:0] word_o,
    input  logic             pop_i,
    output logic             drop_o
);

  `include "tg_assert.svh"

  localparam int unsigned PackerW = $clog2(NumPacker);
  localparam int unsigned CountW = $clog2(SymPerRec);
  localparam int unsigned QAddrW = $clog2(SymQueueDepth);
  localparam int unsigned QPtrW = QAddrW + 1;
  localparam int unsigned SelW = $clog2(SymWords);
  localparam int unsigned RecCountW = 15;  // records of a packer, header INFO [15:1]
  localparam int unsigned FirstSymWord = 3;

  typedef logic [SymPerRec-1:0][SoftW-1:0] sym_data_t;

  typedef struct packed {
    logic [PackerW-1:0]   packer;
    logic [TimeW-1:0]     stamp;
    logic [RecCountW-1:0] count;
    sym_data_t            data;
  } sym_rec_t;

  // ===========================================================================
  // Packers, one per channel and branch
  // ===========================================================================

  logic     [  PackerW-1:0]                           packer;
  logic     [NumPacker-1:0][   CountW-1:0]            count_q;
  logic     [NumPacker-1:0][    TimeW-1:0]            stamp_q;
  logic     [NumPacker-1:0][RecCountW-1:0]            rec_count_q;
  logic     [NumPacker-1:0][SymPerRec-2:0][SoftW-1:0] data_q;
  logic     [NumPacker-1:0]                           take_packer;
  logic                                               take;
  logic                                               full_record;
  sym_rec_t                                           record;

  assign packer      = {soft_i.chan, soft_i.q_branch};
  assign take        = soft_i.valid && enable_i;
  assign full_record = take && count_q[packer] == CountW'(SymPerRec - 1);

  for (genvar p = 0; p < NumPacker; p++) begin : g_packer
    assign take_packer[p] = take && packer == PackerW'(p);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[p] <= '0;
        rec_count_q[p] <= '0;
      end else if (!enable_i) begin
        count_q[p] <= '0;
        rec_count_q[p] <= '0;
      end else if (take_packer[p]) begin
        count_q[p] <= count_q[p] + CountW'(1);
        if (count_q[p] == CountW'(SymPerRec - 1)) begin
          rec_count_q[p] <= rec_count_q[p] + RecCountW'(1);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (take_packer[p] && count_q[p] == '0) begin
        stamp_q[p] <= time_i;
      end
    end

    for (genvar k = 0; k < SymPerRec - 1; k++) begin : g_slot
      always_ff @(posedge clk_i) begin
        if (take_packer[p] && count_q[p] == CountW'(k)) begin
          data_q[p][k] <= soft_i.value;
        end
      end
    end
  end

  // The completing packer is read through a one-hot decode, so the wide
  // select is driven by logic rather than straight from the input register.
  logic [NumPacker-1:0]            packer_hot;
  logic [    TimeW-1:0]            stamp_sel;
  logic [RecCountW-1:0]            rec_count_sel;
  logic [SymPerRec-2:0][SoftW-1:0] data_sel;

  always_comb begin
    stamp_sel     = '0;
    rec_count_sel = '0;
    data_sel      = '0;
    for (int p = 0; p < NumPacker; p++) begin
      packer_hot[p] = packer == PackerW'(p);
      stamp_sel     = stamp_sel | ({TimeW{packer_hot[p]}} & stamp_q[p]);
      rec_count_sel = rec_count_sel | ({RecCountW{packer_hot[p]}} & rec_count_q[p]);
      data_sel      = data_sel | ({(SymPerRec - 1) * SoftW{packer_hot[p]}} & data_q[p]);
    end
  end

  assign record.packer = packer;
  assign record.stamp  = (count_q[packer] == '0) ? time_i : stamp_sel;
  assign record.count  = rec_count_sel;
  assign record.data   = {soft_i.value, data_sel};

  // ===========================================================================
  // Record queue
  // ===========================================================================

  sym_rec_t             queue_q    [SymQueueDepth];
  logic     [QPtrW-1:0] wr_ptr_q;
  logic     [QPtrW-1:0] rd_ptr_q;
  logic                 queue_full;
  logic                 push;
  sym_rec_t             head;
  logic     [ SelW-1:0] word_sel;

  assign queue_full = (wr_ptr_q - rd_ptr_q) == QPtrW'(SymQueueDepth);
  assign push       = full_record && !queue_full;
  assign drop_o     = full_record && queue_full;

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[wr_ptr_q[QAddrW-1:0]] <= record;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + QPtrW'(1);
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + QPtrW'(1);
      end
    end
  end

  // ===========================================================================
  // Record words
  // ===========================================================================

  assign head    = queue_q[rd_ptr_q[QAddrW-1:0]];
  assign valid_o = wr_ptr_q != rd_ptr_q;
  assign len_o   = LenW'(SymRecLen);

  assign word_sel = SelW'(index_i - LenW'(FirstSymWord));

  // index 0 is the header, the sequence word is inserted by the arbiter
  always_comb begin
    case (index_i)
      LenW'(0):
      word_o = make_header(RecSymbol, head.packer[PackerW-1:1], LenW'(SymRecLen),
                           {head.count, head.packer[0]});
      LenW'(1): word_o = head.stamp[31:0];
      LenW'(2): word_o = head.stamp[63:32];
      default: word_o = head.data[word_sel*(WordW/SoftW)+:(WordW/SoftW)];
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(a_pop_valid, pop_i, valid_o)
  `TG_ASSERT(a_queue_bound, (wr_ptr_q - rd_ptr_q) <= QPtrW'(SymQueueDepth))
  `TG_ASSERT_KNOWN(a_soft_valid_known, soft_i.valid)
  `TG_COVER(c_queue_full_drop, drop_o)

endmodule
