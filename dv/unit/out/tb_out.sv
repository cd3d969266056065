// -----------------------------------------------------------------------------
// tb_out.sv : tg_out staging, drop and sequence bench
// -----------------------------------------------------------------------------

module tb_out;

  import tg_pkg::*;
  import tb_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned NumPacker = 2 * NumChan;
  localparam int unsigned SymPerRecord = 32;
  localparam int unsigned EventQueueDepth = 16;
  localparam int unsigned FifoRows = 2048;
  localparam longint TimeStart = 64'h0000_0001_FFFF_F000;

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================

  logic clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  logic                       rst_ni;
  out_cfg_t                   cfg;
  rec_word_t                  meas_rec;
  soft_sym_t                  symbol_in;
  event_t      [NumEvSrc-1:0] events_in;
  logic        [   TimeW-1:0] time_now;
  logic        [   WordW-1:0] tdata;
  logic                       tvalid;
  logic                       tready;
  logic                       tlast;
  out_status_t                status;
  logic                       overflow;

  tg_out u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .meas_rec_i   (meas_rec),
      .soft_i       (symbol_in),
      .event_i      (events_in),
      .time_i       (time_now),
      .axis_tdata_o (tdata),
      .axis_tvalid_o(tvalid),
      .axis_tready_i(tready),
      .axis_tlast_o (tlast),
      .status_o     (status),
      .overflow_o   (overflow)
  );

  tb_watchdog #(.MaxCycles(2_000_000)) u_watchdog (.clk(clk));

  tb_random rng;
  string    test_case;
  longint   cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Expected records
  // ===========================================================================

  // Every record offered with its source enabled gets an order number per
  // source. A received record must match an offered one exactly, and within a
  // source the order numbers must rise. Whatever was offered and never
  // received has been dropped, and OUT_OVERFLOW must count exactly that.
  typedef struct {
    logic [31:0] words[$];  // without the sequence word
    longint      order;
    bit          seen;
  } expect_t;

  expect_t            meas_expect       [longint];  // by record number in word 2
  expect_t            sym_expect        [longint];  // by packer * 2^15 + count
  expect_t            event_expect      [longint];  // by argument
  longint             offered           [        3];
  longint             received          [        3];
  longint             last_order        [        3];

  // packer state of the reference
  logic        [ 7:0] pack_sym          [NumPacker]                              [$];
  logic        [63:0] pack_stamp        [NumPacker];
  int unsigned        pack_count        [NumPacker];
  longint             sym_completions;

  // sink and sequence
  real                stall_probability;
  bit                 hold_tready;
  logic        [31:0] current           [        $];
  bit                 held_beat;
  logic        [31:0] held_data;
  logic               held_last;
  bit                 seq_started;
  logic        [31:0] next_seq;
  longint             seq_gaps;
  longint             records;
  longint             meas_number;
  logic        [15:0] event_number;
  longint             overflow_pulses;
  logic        [31:0] overflow_before;
  int unsigned        most_rows;

  function automatic void model_reset();
    meas_expect.delete();
    sym_expect.delete();
    event_expect.delete();
    for (int s = 0; s < 3; s++) begin
      offered[s]    = 0;
      received[s]   = 0;
      last_order[s] = -1;
    end
    for (int p = 0; p < NumPacker; p++) begin
      pack_sym[p].delete();
      pack_count[p] = 0;
    end
    current.delete();
    held_beat       = 1'b0;
    seq_started     = 1'b0;
    next_seq        = '0;
    seq_gaps        = 0;
    records         = 0;
    overflow_pulses = 0;
    most_rows       = 0;
  endfunction

  // ===========================================================================
  // Input drivers, one call per cycle before its rising edge
  // ===========================================================================

  function automatic void offer_event(int source, logic [1:0] chan, event_e code);
    expect_t entry;
    rec_header_t header;
    events_in[source].valid = 1'b1;
    events_in[source].chan  = chan;
    events_in[source].code  = code;
    events_in[source].arg   = event_number;
    if (cfg.event_enable) begin
      header = '0;
      header.rtype = RecEvent;
      header.chan = chan;
      header.length = 8'd5;
      header.info = {6'd0, 2'(source), 4'd0, code};
      entry.words = '{header, time_now[31:0], time_now[63:32], {16'd0, event_number}};
      entry.order = offered[2]++;
      entry.seen = 1'b0;
      tb_check(!event_expect.exists(event_number), "bench: event argument used twice");
      event_expect[event_number] = entry;
    end
    event_number++;
  endfunction

  // one symbol for packer p, with the enable of this cycle
  function automatic void offer_symbol(int p, logic [7:0] value);
    expect_t entry;
    rec_header_t header;
    symbol_in.valid    = 1'b1;
    symbol_in.chan     = 2'(p / 2);
    symbol_in.q_branch = 1'(p % 2);
    symbol_in.value    = value;
    if (!cfg.symbol_enable) return;
    if (pack_sym[p].size() == 0) pack_stamp[p] = time_now;
    pack_sym[p].push_back(value);
    if (pack_sym[p].size() < SymPerRecord) return;
    header = '0;
    header.rtype = RecSymbol;
    header.chan = 2'(p / 2);
    header.length = 8'd12;
    header.info = {15'(pack_count[p]), 1'(p % 2)};
    entry.words = '{header, pack_stamp[p][31:0], pack_stamp[p][63:32]};
    for (int w = 0; w < 8; w++) begin
      entry.words.push_back(
          {pack_sym[p][4*w+3], pack_sym[p][4*w+2], pack_sym[p][4*w+1], pack_sym[p][4*w]});
    end
    entry.order = sym_completions++;
    entry.seen = 1'b0;
    sym_expect[longint'(p)*32768+longint'(pack_count[p])] = entry;
    offered[1]++;
    pack_count[p] = (pack_count[p] + 1) % 32768;
    pack_sym[p].delete();
  endfunction

  // Measurement records are driven word by word from a queue, at most one
  // word per cycle. The enable at the header decides for the whole record.
  typedef struct {
    logic [31:0] word;
    logic [1:0]  chan;
    bit          last;
    longint      number;
  } meas_beat_t;

  meas_beat_t  meas_beats                                              [$];
  int unsigned meas_gap;  // one word in meas_gap + 1 cycles on average
  expect_t     meas_building;
  bit          meas_taking;

  function automatic void queue_meas(int length, logic [1:0] chan);
    rec_header_t header;
    meas_beat_t  beat;
    header        = '0;
    header.rtype  = RecMeas;
    header.chan   = chan;
    header.length = 8'(length);
    header.info   = 16'(meas_number);
    for (int w = 0; w < length - 1; w++) begin
      case (w)
        0:       beat.word = header;
        1:       beat.word = 32'(meas_number);
        default: beat.word = 32'(rng.next64());
      endcase
      beat.chan   = chan;
      beat.last   = w == length - 2;
      beat.number = meas_number;
      meas_beats.push_back(beat);
    end
    meas_number++;
  endfunction

  function automatic void drive_meas_word();
    meas_beat_t beat;
    if (meas_beats.size() == 0) return;
    if (meas_gap > 0 && rng.below(meas_gap + 1) != 0) return;
    beat           = meas_beats.pop_front();
    meas_rec.valid = 1'b1;
    meas_rec.data  = beat.word;
    meas_rec.chan  = beat.chan;
    meas_rec.last  = beat.last;
    if (beat.word[31:28] == RecMeas && meas_building.words.size() == 0) begin
      meas_taking = cfg.meas_enable;
    end
    meas_building.words.push_back(beat.word);
    if (beat.last) begin
      if (meas_taking) begin
        meas_building.order = offered[0]++;
        meas_building.seen = 1'b0;
        meas_expect[beat.number] = meas_building;
      end
      meas_building.words.delete();
    end
  endfunction

  function automatic void clear_inputs();
    meas_rec  = '0;
    symbol_in = '0;
    events_in = '0;
  endfunction

  // a code that the source can raise
  function automatic event_e code_of(int source);
    case (source)
      EvSrcSup: begin
        case (rng.below(
            6
        ))
          0:       return EvState;
          1:       return EvFalseLock;
          2:       return EvSlip;
          3:       return EvAcqTimeout;
          4:       return EvLockLoss;
          default: return EvCommit;
        endcase
      end
      EvSrcAcq: return rng.chance(0.5) ? EvRecentre : EvDetect;
      default: begin
        case (rng.below(
            3
        ))
          0:       return EvPpsMissing;
          1:       return EvPpsEarly;
          default: return EvPpsRestored;
        endcase
      end
    endcase
  endfunction

  // event number of each source's event per cycle, for the source-order check
  longint cycle_events[$];

  function automatic void offer_events(int count);
    longint numbers[3];
    int     sources[$];
    for (int s = 0; s < NumEvSrc; s++) numbers[s] = -1;
    for (int s = 0; s < NumEvSrc; s++) sources.push_back(s);
    // a random choice of sources, presented in source order
    while (sources.size() > count) sources.delete(rng.below(sources.size()));
    foreach (sources[i]) begin
      numbers[sources[i]] = cfg.event_enable ? longint'(event_number) : -1;
      offer_event(sources[i], 2'(rng.below(NumChan)), code_of(sources[i]));
    end
    if (count > 0) for (int s = 0; s < NumEvSrc; s++) cycle_events.push_back(numbers[s]);
  endfunction

  // Ends the current cycle: the inputs set since the last call are sampled
  // at this rising edge, and the next cycle's inputs start cleared.
  task automatic step();
    @(posedge clk);
    #1;
    time_now = time_now + 64'd1;
    clear_inputs();
  endtask

  // ===========================================================================
  // Sink and record checks
  // ===========================================================================

  always @(negedge clk) begin
    if (hold_tready) tready = 1'b0;
    else tready = !rng.chance(stall_probability);
  end

  function automatic string key_text(int source, longint key);
    case (source)
      0:       return $sformatf("measurement %0d", key);
      1:       return $sformatf("packer %0d record %0d", key / 32768, key % 32768);
      default: return $sformatf("event %0d", key);
    endcase
  endfunction

  function automatic void match(int source, longint key, ref expect_t book[longint]);
    bit same;
    if (!book.exists(key)) begin
      tb_error($sformatf("out: %s received but never offered", key_text(source, key)));
      return;
    end
    tb_check(!book[key].seen, $sformatf("out: %s received twice", key_text(source, key)));
    same = book[key].words.size() + 1 == current.size() && book[key].words[0] == current[0];
    for (int w = 1; w < book[key].words.size() && same; w++) begin
      same = book[key].words[w] == current[w+1];
    end
    tb_check(same, $sformatf(
             "out: %s differs, header %h expected %h",
             key_text(
                 source, key
             ),
             current[0],
             book[key].words[0]
             ));
    tb_check(book[key].order > last_order[source], $sformatf(
             "out: %s (order %0d) after order %0d",
             key_text(
                 source, key
             ),
             book[key].order,
             last_order[source]
             ));
    last_order[source] = book[key].order;
    book[key].seen = 1'b1;
    received[source]++;
  endfunction

  function automatic void check_record();
    rec_header_t        header;
    logic        [31:0] gap;
    int                 packer;
    header = rec_header_t'(current[0]);
    records++;
    tb_check(current.size() >= 2 && header.length == current.size(), $sformatf(
             "out: header %h with TLAST after %0d words", current[0], current.size()));
    if (current.size() < 2) return;

    gap = seen_gap(current[1]);
    if (gap < 32'h8000_0000) seq_gaps += gap;
    next_seq    = current[1] + 1;
    seq_started = 1'b1;

    case (header.rtype)
      RecMeas: begin
        if (current.size() >= 3) match(0, longint'(current[2]), meas_expect);
        else match(0, longint'(header.info), meas_expect);
      end
      RecSymbol: begin
        packer = 2 * int'(header.chan) + int'(header.info[0]);
        match(1, longint'(packer) * 32768 + longint'(header.info[15:1]), sym_expect);
      end
      RecEvent: begin
        if (current.size() == 5) match(2, longint'(current[4][15:0]), event_expect);
        else tb_error($sformatf("out: event record of %0d words", current.size()));
      end
      default: tb_error($sformatf("out: header %h of unknown type", current[0]));
    endcase
  endfunction

  function automatic logic [31:0] seen_gap(logic [31:0] seq);
    logic [31:0] gap;
    gap = seq_started ? seq - next_seq : seq;
    tb_check(gap < 32'h8000_0000, $sformatf("out: sequence %0d after %0d", seq, next_seq - 32'd1));
    return gap;
  endfunction

  always @(posedge clk) begin
    if (rst_ni) begin
      if (held_beat) begin
        tb_check(tvalid === 1'b1 && tdata === held_data && tlast === held_last,
                 "out: beat changed or withdrawn while stalled");
      end
      if (tvalid === 1'b1 && tready) begin
        current.push_back(tdata);
        if (tlast === 1'b1) begin
          check_record();
          current.delete();
        end else if (current.size() > 40) begin
          tb_error("out: no TLAST within 40 words");
          current.delete();
        end
        held_beat = 1'b0;
      end else begin
        held_beat = tvalid === 1'b1;
        held_data = tdata;
        held_last = tlast;
      end

      // the flag is high in the cycle after a drop, and so is the new count
      tb_check(overflow === (status.overflow != overflow_before), $sformatf(
               "out: overflow_o %b with OUT_OVERFLOW %0d after %0d in cycle %0d",
               overflow,
               status.overflow,
               overflow_before,
               cycle
               ));
      if (overflow === 1'b1) overflow_pulses++;
      overflow_before = status.overflow;
      tb_check(status.fifo_words <= FifoRows, $sformatf(
               "out: FIFO level %0d above the depth", status.fifo_words));
      if (status.fifo_words > most_rows) most_rows = status.fifo_words;
    end else begin
      overflow_before = '0;
      tb_check(tvalid === 1'b0, "out: TVALID high in reset");
    end
  end

  // ===========================================================================
  // Shared steps
  // ===========================================================================

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      drive_meas_word();
      step();
    end
  endtask

  // Lets the unit empty with every source quiet and the sink ready, then
  // checks that the records never received are exactly those counted.
  task automatic drain_and_account(string label);
    longint lost;
    longint stall_before;
    stall_before      = longint'(stall_probability * 1000.0);
    hold_tready       = 1'b0;
    stall_probability = 0.0;
    while (meas_beats.size() > 0) idle(1);
    idle(100);
    for (
        int waited = 0; waited < 10_000 && (status.fifo_words != 0 || tvalid === 1'b1); waited++
    ) begin
      idle(1);
    end
    idle(100);
    tb_check(status.fifo_words == 0 && tvalid === 1'b0 && current.size() == 0, $sformatf(
             "%s: level %0d, TVALID %b after the drain", label, status.fifo_words, tvalid));
    lost = 0;
    for (int s = 0; s < 3; s++) lost += offered[s] - received[s];
    tb_check(
        longint'(status.overflow) == lost, $sformatf(
        "%s: OUT_OVERFLOW %0d, records offered and never received %0d", label, status.overflow, lost
        ));
    tb_check(seq_gaps + longint'(status.next_seq - next_seq) == lost && seq_started, $sformatf(
             "%s: sequence gaps %0d and %0d trailing, %0d lost",
             label,
             seq_gaps,
             status.next_seq - next_seq,
             lost
             ));
    tb_check(
        longint'(status.next_seq) == records + lost, $sformatf(
        "%s: next sequence %0d, %0d records and %0d lost", label, status.next_seq, records, lost));
    tb_info($sformatf(
            "%s: offered %0d/%0d/%0d, received %0d/%0d/%0d, dropped %0d, most rows %0d",
            label,
            offered[0],
            offered[1],
            offered[2],
            received[0],
            received[1],
            received[2],
            lost,
            most_rows
            ));
    stall_probability = real'(stall_before) / 1000.0;
  endtask

  function automatic longint dropped(int source);
    return offered[source] - received[source];
  endfunction

  // ===========================================================================
  // Event bursts
  // ===========================================================================

  task automatic test_events();
    int unsigned        cycles;
    longint             drops;
    longint             bound;
    logic        [31:0] seq_before;
    int                 holes;

    cycles = tb_int_arg("cycles", 3000);
    tb_info($sformatf("three events in every cycle for %0d cycles, sink ready", cycles));
    stall_probability = 0.0;
    repeat (cycles) begin
      offer_events(3);
      step();
    end
    drain_and_account("burst");

    // With the sink ready the FIFO never fills, so every loss is an event
    // queue drop. The arbiter takes one record at a time and a 5-word record
    // holds it for six cycles, so at most 16 + cycles / 6 + 1 can have left.
    tb_check(most_rows + 3 <= FifoRows, $sformatf("burst: FIFO reached %0d rows", most_rows));
    drops = dropped(2);
    bound = 3 * longint'(cycles) - EventQueueDepth - longint'(cycles) / 6 - 1;
    tb_check(drops >= bound, $sformatf(
             "burst: %0d events dropped, at least %0d expected", drops, bound));

    // events of one cycle that were kept precede, in source order, those dropped
    holes = 0;
    for (int i = 0; i + 2 < cycle_events.size(); i += 3) begin
      for (int s = 0; s < 2; s++) begin
        if (cycle_events[i+s] >= 0 && cycle_events[i+s+1] >= 0 &&
            !event_expect[cycle_events[i+s]].seen && event_expect[cycle_events[i+s+1]].seen)
          holes++;
      end
    end
    tb_check(holes == 0, $sformatf("burst: %0d cycles kept an event after a dropped one", holes));
    cycle_events.delete();

    tb_info("event records disabled");
    cfg.event_enable = 1'b0;
    seq_before       = status.next_seq;
    repeat (500) begin
      offer_events(1 + rng.below(3));
      step();
    end
    idle(200);
    tb_check(status.next_seq == seq_before && !overflow, $sformatf(
             "disabled: sequence %0d after %0d", status.next_seq, seq_before));
    cfg.event_enable = 1'b1;

    tb_info("one event per cycle with the sink stalled past the FIFO depth");
    hold_tready = 1'b1;
    repeat (6 * FifoRows) begin
      offer_events(rng.below(4) == 0 ? 0 : 1);
      step();
    end
    tb_check(most_rows + 2 >= FifoRows, $sformatf("stall: FIFO reached only %0d rows", most_rows));
    drain_and_account("stall");

    tb_info("random bursts and random stalls");
    stall_probability = 0.6;
    repeat (20_000) begin
      offer_events(rng.chance(0.1) ? 3 : rng.below(2));
      step();
    end
    drain_and_account("random");
    tb_check(overflow_pulses > 0, "events: overflow_o never high");
  endtask

  // ===========================================================================
  // Soft-symbol queue
  // ===========================================================================

  // 31 symbols to every packer, then the 32nd to each in eight cycles running
  task automatic symbol_round(bit with_meas, bit with_events);
    for (int k = 0; k < SymPerRecord * NumPacker; k++) begin
      if (k < (SymPerRecord - 1) * NumPacker) offer_symbol(k % NumPacker, 8'(rng.next64()));
      else offer_symbol(k - (SymPerRecord - 1) * NumPacker, 8'(rng.next64()));
      if (with_meas && meas_beats.size() < 64) queue_meas(32, 2'(rng.below(NumChan)));
      drive_meas_word();
      if (with_events && k % 8 == 0) offer_events(1);
      step();
    end
  endtask

  task automatic test_symbols();
    longint drops;
    int     rounds;

    rounds = tb_int_arg("rounds", 16);
    tb_info("symbols alone, one record per packer per round, sink ready");
    stall_probability = 0.0;
    meas_gap = 0;
    repeat (4) symbol_round(1'b0, 1'b0);
    drain_and_account("alone");
    tb_check(dropped(1) == 0, $sformatf("alone: %0d symbol records dropped", dropped(1)));

    tb_info($sformatf("%0d rounds against 32-word measurement records and events", rounds));
    repeat (rounds) symbol_round(1'b1, 1'b1);
    drain_and_account("queue");
    tb_check(most_rows + 16 <= FifoRows, $sformatf("queue: FIFO reached %0d rows", most_rows));
    drops = dropped(1);
    tb_check(drops > 0, "queue: no symbol record dropped at the full queue");

    tb_info("SYMBOL_EN cleared with partial records");
    sym_expect.delete();
    for (int k = 0; k < 10 * NumPacker; k++) begin
      offer_symbol(k % NumPacker, 8'(rng.next64()));
      step();
    end
    cfg.symbol_enable = 1'b0;
    for (int p = 0; p < NumPacker; p++) begin
      pack_sym[p].delete();
      pack_count[p] = 0;
    end
    for (int k = 0; k < 3 * NumPacker; k++) begin
      offer_symbol(k % NumPacker, 8'(rng.next64()));
      step();
    end
    cfg.symbol_enable = 1'b1;
    repeat (2) symbol_round(1'b0, 1'b0);
    drain_and_account("restart");
    for (int p = 0; p < NumPacker; p++) begin
      tb_check(sym_expect.exists(p * 32768) && sym_expect[p*32768].seen, $sformatf(
               "restart: packer %0d record 0 not received", p));
    end

    tb_info("symbols with the sink stalled");
    hold_tready = 1'b1;
    repeat (rounds) symbol_round(1'b1, 1'b0);
    drain_and_account("stall");
  endtask

  // ===========================================================================
  // Measurement staging
  // ===========================================================================

  task automatic test_meas();
    int short_length;
    short_length = tb_int_arg("short_length", 3);
    tb_info($sformatf("%0d-word records back to back, sink ready", short_length));
    stall_probability = 0.0;
    meas_gap = tb_int_arg("short_gap", 0);
    repeat (1000) queue_meas(short_length, 2'(rng.below(NumChan)));
    idle(1000);
    drain_and_account("short");
    tb_check(dropped(0) > 0, "short: no measurement record dropped at the staging buffer");

    tb_info($sformatf("every length from %0d to 32 with gaps, enable toggled", short_length));
    meas_gap          = 2;
    stall_probability = 0.3;
    for (int round = 0; round < 40; round++) begin
      for (int length = short_length; length <= 32; length++) begin
        queue_meas(length, 2'(rng.below(NumChan)));
      end
      repeat (400) begin
        if (rng.below(50) == 0) cfg.meas_enable = !cfg.meas_enable;
        drive_meas_word();
        if (rng.below(20) == 0) offer_events(1);
        if (rng.below(4) == 0) offer_symbol(rng.below(NumPacker), 8'(rng.next64()));
        step();
      end
    end
    cfg.meas_enable = 1'b1;
    drain_and_account("lengths");
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================

  // Two-word measurement records are left to out_meas_short, so that their
  // known fault does not mask this test.
  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      stall_probability = 0.4;
      hold_tready       = round % 2 == 1;
      repeat (300 + rng.below(
          3000
      )) begin
        if (meas_beats.size() < 64) queue_meas(3 + rng.below(30), 2'(rng.below(NumChan)));
        drive_meas_word();
        offer_symbol(rng.below(NumPacker), 8'(rng.next64()));
        if (rng.below(6) == 0) offer_events(1 + rng.below(3));
        step();
      end
      @(negedge clk);
      rst_ni = 1'b0;
      #1;
      tb_check(tvalid === 1'b0 && tlast === 1'b0, "reset: TVALID or TLAST high in reset");
      repeat (1 + rng.below(4)) @(posedge clk);
      @(negedge clk);
      rst_ni = 1'b1;
      meas_beats.delete();
      meas_building.words.delete();
      model_reset();
      hold_tready = 1'b0;
      step();
      tb_check(status.overflow == 0 && status.next_seq == 0 && status.fifo_words == 0, $sformatf(
               "reset: status %0d %0d %0d after reset",
               status.overflow,
               status.next_seq,
               status.fifo_words
               ));

      // traffic from the first cycle after reset
      stall_probability = 0.2;
      repeat (2) symbol_round(1'b1, 1'b1);
      drain_and_account($sformatf("reset %0d", round));
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    rst_ni = 1'b1;
    #1;
    rst_ni            = 1'b0;
    cfg               = '{meas_enable: 1'b1, symbol_enable: 1'b1, event_enable: 1'b1};
    time_now          = TimeStart;
    tready            = 1'b1;
    hold_tready       = 1'b0;
    stall_probability = 0.0;
    meas_gap          = 0;
    meas_number       = 0;
    event_number      = '0;
    sym_completions   = 0;
    clear_inputs();
    model_reset();
    rng       = new(tb_seed(1));
    test_case = tb_case("events");
    tb_info($sformatf("case %s seed %0d", test_case, tb_seed(1)));
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;
    step();

    case (test_case)
      "events":  test_events();
      "symbols": test_symbols();
      "meas":    test_meas();
      "reset":   test_reset();
      default:   tb_error($sformatf("unknown case %s", test_case));
    endcase
    tb_finish();
  end

endmodule
