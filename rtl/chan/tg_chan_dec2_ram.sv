// -----------------------------------------------------------------------------
// tg_chan_dec2_ram.sv : half-band decimator with its line in RAM
// -----------------------------------------------------------------------------

module tg_chan_dec2_ram
  import tg_pkg::*;
  import tg_chan_coef_pkg::*;
#(
    parameter int unsigned             NumTaps            = 63,
    parameter int unsigned             InW                = 16,
    parameter int unsigned             OutW               = 16,
    parameter int unsigned             TagW               = 1,
    parameter int unsigned             NumTerms           = 17,
    parameter logic signed [CoefW-1:0] Coef    [NumTerms] = '{default: '0}
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    in_valid_i,
    input logic        [ChanW-1:0] in_chan_i,
    input logic                    in_even_i,
    input logic        [ TagW-1:0] in_tag_i,
    input logic signed [  InW-1:0] in_re_i,
    input logic signed [  InW-1:0] in_im_i,

    input logic             start_i,
    input logic [ChanW-1:0] start_chan_i,

    output logic                    out_valid_o,
    output logic        [ChanW-1:0] out_chan_o,
    output logic        [ TagW-1:0] out_tag_o,
    output logic signed [ OutW-1:0] out_re_o,
    output logic signed [ OutW-1:0] out_im_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Quarter = (NumTaps + 1) / 4;
  localparam int unsigned Terms = Quarter + 1;
  localparam int unsigned LineLen = 2 * Quarter;
  localparam int unsigned SlotW = $clog2(LineLen);
  localparam int unsigned NumBank = 2;
  localparam int unsigned BankDepth = NumChan * LineLen / NumBank;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned SampleW = 2 * InW;
  localparam int unsigned PairW = 2 * SampleW;
  localparam int unsigned Cycles = Terms;
  localparam int unsigned CountW = $clog2(Cycles);
  localparam int unsigned ReadW = $clog2(Quarter);
  localparam int unsigned NumMul = 1;
  localparam int unsigned NumPart = 2;  // re, im
  localparam int unsigned NumHalf = 2;  // low and high half products
  localparam int unsigned Lead = 2;  // start_i ahead of the line being taken

  // ===========================================================================
  // Newest pair
  // ===========================================================================

  // A RAM word holds an even sample and the odd sample that came before it,
  // {odd im, odd re, even im, even re}. The newest word of a channel waits in
  // a register until the engine has used it for the output that it starts,
  // and is written to the RAM after that output's reads.
  logic [NumChan-1:0]            pend_we;
  logic [NumChan-1:0]            shift_we;
  logic [NumChan-1:0][PairW-1:0] newest;
  logic [NumChan-1:0][SlotW-1:0] head;
  logic [NumChan-1:0]            wr_sel;
  logic                          wr_now;

  for (genvar c = 0; c < NumChan; c++) begin : g_line
    logic [SampleW-1:0] pend_q;
    logic [  PairW-1:0] newest_q;
    logic [  SlotW-1:0] head_q;

    assign pend_we[c]  = in_valid_i && !in_even_i && (in_chan_i == ChanW'(c));
    assign shift_we[c] = in_valid_i && in_even_i && (in_chan_i == ChanW'(c));

    always_ff @(posedge clk_i) begin
      if (pend_we[c]) begin
        pend_q <= {in_im_i, in_re_i};
      end
      if (shift_we[c]) begin
        newest_q <= {pend_q, in_im_i, in_re_i};
      end
    end

    // slot of the newest word, once written
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q <= '0;
      end else if (wr_now && wr_sel[c]) begin
        head_q <= head_q + 1'b1;
      end
    end

    assign newest[c] = newest_q;
    assign head[c]   = head_q;
  end

  // ===========================================================================
  // Read sequencer
  // ===========================================================================

  // Term k adds line[k] and line[LineLen-1-k], which lie at slots head - k
  // and head + 1 + k. The two slots always differ in their lowest bit, so
  // bank 0 holds the even slots and bank 1 the odd ones and every term reads
  // one word from each. Term 0 takes line[0] from the newest register. The
  // word of line[Quarter-1] also holds the odd sample of the centre tap.
  logic             rd_run_q;
  logic [ReadW-1:0] rd_count_q;
  logic [ChanW-1:0] rd_chan_q;
  logic [SlotW-1:0] a_slot_q;
  logic [SlotW-1:0] b_slot_q;
  logic             rd_run_d;
  logic [ChanW-1:0] rd_chan_d;
  logic [SlotW-1:0] a_slot_d;
  logic [SlotW-1:0] b_slot_d;
  logic             rd_last;

  assign rd_last = rd_run_q && (rd_count_q == ReadW'(Quarter - 1));

  always_comb begin
    rd_run_d  = rd_run_q && !rd_last;
    rd_chan_d = rd_chan_q;
    a_slot_d  = a_slot_q - 1'b1;
    b_slot_d  = b_slot_q + 1'b1;
    if (start_i) begin
      rd_run_d  = 1'b1;
      rd_chan_d = start_chan_i;
      a_slot_d  = head[start_chan_i];
      b_slot_d  = head[start_chan_i] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_run_q   <= 1'b0;
      rd_count_q <= '0;
      rd_chan_q  <= '0;
      a_slot_q   <= '0;
      b_slot_q   <= '0;
    end else begin
      rd_run_q   <= rd_run_d;
      rd_count_q <= start_i ? '0 : rd_count_q + 1'b1;
      rd_chan_q  <= rd_chan_d;
      a_slot_q   <= a_slot_d;
      b_slot_q   <= b_slot_d;
    end
  end

  // ===========================================================================
  // Line RAM
  // ===========================================================================

  // Every port of the two banks is driven from a register. The write of the
  // newest word takes the cycle after the last read of its output.
  logic [NumBank-1:0]                ram_req_q;
  logic [NumBank-1:0]                ram_we_q;
  logic [NumBank-1:0][BankAddrW-1:0] ram_addr_q;
  logic [  PairW-1:0]                ram_wdata_q;
  logic [NumBank-1:0][    PairW-1:0] ram_rdata;
  logic [  SlotW-1:0]                wr_slot;
  logic [  PairW-1:0]                wr_word;
  logic [NumBank-1:0][    SlotW-1:0] rd_slot;

  assign wr_now = rd_last && (wr_sel != '0);

  always_comb begin
    wr_slot = '0;
    wr_word = '0;
    for (int c = 0; c < NumChan; c++) begin
      wr_slot = wr_slot | (head[c] & {SlotW{wr_sel[c]}});
      wr_word = wr_word | (newest[c] & {PairW{wr_sel[c]}});
    end
  end

  assign rd_slot[0] = a_slot_d[0] ? b_slot_d : a_slot_d;
  assign rd_slot[1] = a_slot_d[0] ? a_slot_d : b_slot_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q  <= '0;
      ram_we_q   <= '0;
      ram_addr_q <= '0;
    end else begin
      for (int b = 0; b < NumBank; b++) begin
        if (rd_run_d) begin
          ram_req_q[b]  <= 1'b1;
          ram_we_q[b]   <= 1'b0;
          ram_addr_q[b] <= {rd_chan_d, rd_slot[b][SlotW-1:1]};
        end else begin
          ram_req_q[b]  <= wr_now && (wr_slot[0] == 1'(b));
          ram_we_q[b]   <= 1'b1;
          ram_addr_q[b] <= {rd_chan_q, wr_slot[SlotW-1:1]};
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ram_wdata_q <= wr_word;
  end

  for (genvar b = 0; b < NumBank; b++) begin : g_bank
    tg_ram_sp #(
        .Depth(BankDepth),
        .Width(PairW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req_q[b]),
        .we_i   (ram_we_q[b]),
        .addr_i (ram_addr_q[b]),
        .wdata_i(ram_wdata_q),
        .rdata_o(ram_rdata[b])
    );
  end

  // The bank of line[k] travels with the read to the cycle in which its
  // data leaves the RAM wrapper.
  logic a_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_bank_q <= 1'b0;
    end else begin
      a_bank_q <= a_slot_q[0];
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  // The start is taken Lead cycles after start_i, once its channel has
  // received an even sample, so no output is made from a line that was never
  // written. The terms then run in the cycles in which their words leave
  // the RAM wrapper.
  logic [   Lead-1:0] early_q;
  logic [  ChanW-1:0] early_chan_q[   Lead];
  logic               run_q;
  logic [ CountW-1:0] count_q;
  logic [  ChanW-1:0] chan_q;
  logic               last_term;
  logic [NumChan-1:0] primed;
  logic [   TagW-1:0] tag         [NumChan];
  logic               shift_even;
  logic               start;
  logic [  ChanW-1:0] start_chan;
  logic               start_same;
  logic               take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q      <= '0;
      early_chan_q <= '{default: '0};
    end else begin
      early_q         <= {early_q[Lead-2:0], start_i};
      early_chan_q[0] <= start_chan_i;
      for (int i = 1; i < Lead; i++) begin
        early_chan_q[i] <= early_chan_q[i-1];
      end
    end
  end

  assign start      = early_q[Lead-1];
  assign start_chan = early_chan_q[Lead-1];
  assign last_term  = (count_q == CountW'(Cycles - 1));
  assign shift_even = in_valid_i && in_even_i;
  assign start_same = start && shift_even && (start_chan == in_chan_i);
  assign take       = start && (primed[start_chan] || start_same);

  for (genvar c = 0; c < NumChan; c++) begin : g_chan_state
    logic            primed_q;
    logic [TagW-1:0] tag_q;
    logic            wr_sel_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        primed_q <= 1'b0;
        tag_q    <= '0;
      end else if (shift_we[c]) begin
        primed_q <= 1'b1;
        tag_q    <= in_tag_i;
      end
    end

    // the newest word of a taken channel is owed to the RAM
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_sel_q <= 1'b0;
      end else if (take && (start_chan == ChanW'(c))) begin
        wr_sel_q <= 1'b1;
      end else if (wr_now) begin
        wr_sel_q <= 1'b0;
      end
    end

    assign primed[c] = primed_q;
    assign tag[c]    = tag_q;
    assign wr_sel[c] = wr_sel_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      count_q <= '0;
      chan_q  <= '0;
    end else if (take) begin
      run_q   <= 1'b1;
      count_q <= '0;
      chan_q  <= start_chan;
    end else if (run_q) begin
      run_q   <= !last_term;
      count_q <= count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Operand select
  // ===========================================================================

  // Each part keeps its own copy of the term controls and of the one-hot
  // channel of the newest word, and every half product its own operand
  // registers. The keep attribute stops synthesis from merging the copies.
  logic signed [    InW-1:0] op_a_q       [NumMul][NumPart] [NumHalf];
  logic signed [    InW-1:0] op_b_q       [NumMul][NumPart] [NumHalf];
  logic signed [  CoefW-1:0] coef         [NumMul][NumPart];
  logic signed [  CoefW-1:0] coef_next;
  logic                      first_d;
  logic                      centre_d;
  logic        [NumChan-1:0] newest_sel_d;

  always_comb begin
    coef_next = '0;
    for (int k = 0; k < Cycles; k++) begin
      if (count_q == CountW'(k)) begin
        coef_next = Coef[k];
      end
    end
  end

  assign first_d  = take;
  assign centre_d = run_q && (count_q == CountW'(Cycles - 2));

  for (genvar c = 0; c < NumChan; c++) begin : g_newest_sel
    assign newest_sel_d[c] = take && (start_chan == ChanW'(c));
  end

  for (genvar p = 0; p < NumPart; p++) begin : g_part
    logic                      first_q;
    logic                      centre_q;
    logic                      swap_q;
    logic        [NumChan-1:0] newest_sel_q;
    logic signed [    InW-1:0] word_a;
    logic signed [    InW-1:0] word_b;
    logic signed [    InW-1:0] newest_smp;
    logic signed [    InW-1:0] centre_smp_q;
    logic signed [    InW-1:0] pick_a;
    logic signed [    InW-1:0] pick_b;
    logic signed [  CoefW-1:0] coef_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_q      <= 1'b0;
        centre_q     <= 1'b0;
        swap_q       <= 1'b0;
        newest_sel_q <= '0;
      end else begin
        first_q      <= first_d;
        centre_q     <= centre_d;
        swap_q       <= a_bank_q;
        newest_sel_q <= newest_sel_d;
      end
    end

    assign word_a = swap_q ? ram_rdata[1][p*InW+:InW] : ram_rdata[0][p*InW+:InW];
    assign word_b = swap_q ? ram_rdata[0][p*InW+:InW] : ram_rdata[1][p*InW+:InW];

    always_comb begin
      newest_smp = '0;
      for (int c = 0; c < NumChan; c++) begin
        newest_smp = newest_smp | (newest[c][p*InW+:InW] & {InW{newest_sel_q[c]}});
      end
    end

    // odd sample of the word of line[Quarter-1], for the centre term after it
    always_ff @(posedge clk_i) begin
      if (centre_d) begin
        centre_smp_q <= swap_q ? ram_rdata[1][SampleW+p*InW+:InW] :
            ram_rdata[0][SampleW+p*InW+:InW];
      end
    end

    always_comb begin
      pick_a = word_a;
      pick_b = word_b;
      if (first_q) begin
        pick_a = newest_smp;
      end
      if (centre_q) begin
        pick_a = centre_smp_q;
        pick_b = '0;
      end
    end

    // One operand copy per half product, each a register of its own,
    // because synthesis merges the elements of one array even under the
    // keep attribute.
    for (genvar h = 0; h < NumHalf; h++) begin : g_half
      logic signed [InW-1:0] copy_a_q;
      logic signed [InW-1:0] copy_b_q;

      (* keep *)
      always_ff @(posedge clk_i) begin
        copy_a_q <= pick_a;
        copy_b_q <= pick_b;
      end

      assign op_a_q[0][p][h] = copy_a_q;
      assign op_b_q[0][p][h] = copy_b_q;
    end

    (* keep *)
    always_ff @(posedge clk_i) begin
      coef_q <= coef_next;
    end

    assign coef[0][p] = coef_q;
  end

  logic             sel_valid_q;
  logic             sel_first_q;
  logic             sel_last_q;
  logic [ChanW-1:0] sel_chan_q;
  logic [ TagW-1:0] sel_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_first_q <= 1'b0;
      sel_last_q  <= 1'b0;
      sel_chan_q  <= '0;
      sel_tag_q   <= '0;
    end else begin
      sel_valid_q <= run_q;
      sel_first_q <= (count_q == '0);
      sel_last_q  <= last_term;
      sel_chan_q  <= chan_q;
      sel_tag_q   <= tag[chan_q];
    end
  end

  // ===========================================================================
  // Pre-add, products, sums and rounding
  // ===========================================================================

  tg_chan_dec2_mac #(
      .NumMul (NumMul),
      .InW    (InW),
      .OutW   (OutW),
      .TagW   (TagW),
      .Terms  (Terms),
      .NumPart(NumPart),
      .NumHalf(NumHalf)
  ) u_mac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .op_a_i     (op_a_q),
      .op_b_i     (op_b_q),
      .coef_i     (coef),
      .sel_valid_i(sel_valid_q),
      .sel_first_i(sel_first_q),
      .sel_last_i (sel_last_q),
      .sel_chan_i (sel_chan_q),
      .sel_tag_i  (sel_tag_q),
      .out_valid_o(out_valid_o),
      .out_chan_o (out_chan_o),
      .out_tag_o  (out_tag_o),
      .out_re_o   (out_re_o),
      .out_im_o   (out_im_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // A line is fresh from its even shift until a start takes it. A start in
  // the cycle of the shift takes the new word.
  logic [NumChan-1:0] fresh_line;

  for (genvar c = 0; c < NumChan; c++) begin : g_fresh
    logic fresh_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fresh_q <= 1'b0;
      end else if (shift_we[c] && !start_same) begin
        fresh_q <= 1'b1;
      end else if (take && (start_chan == ChanW'(c))) begin
        fresh_q <= 1'b0;
      end
    end

    assign fresh_line[c] = fresh_q;
  end

`endif

  `TG_ASSERT_INIT(a_terms_match, NumTerms == Terms)
  `TG_ASSERT_INIT(a_half_band_length, NumTaps % 4 == 3)
  `TG_ASSERT_INIT(a_lead, Lead >= 2)
  `TG_ASSERT_IMPL(a_start_when_free, start_i, !rd_run_q && !wr_now && !run_q)
  `TG_ASSERT_IMPL(a_line_fresh, take, fresh_line[start_chan] || start_same)
  `TG_ASSERT_IMPL(a_line_used, shift_even, !fresh_line[in_chan_i])
  `TG_ASSERT_IMPL(a_newest_held, shift_even, !wr_sel[in_chan_i])
  `TG_ASSERT_IMPL(a_write_owed, take, wr_sel == '0)
  `TG_ASSERT_ONEHOT0(a_one_write, wr_sel)
  `TG_ASSERT_IMPL(a_write_after_reads, wr_now, !start_i)
  `TG_ASSERT_IMPL(a_banks_apart, rd_run_q, a_slot_q[0] != b_slot_q[0])
  `TG_ASSERT_KNOWN(a_valid_known, out_valid_o)

endmodule
