// -----------------------------------------------------------------------------
// tg_meas_rec.sv : measurement record assembly and output
// -----------------------------------------------------------------------------

module tg_meas_rec
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic             epoch_i,
    input logic [TimeW-1:0] epoch_time_i,
    input logic [      7:0] index_i,
    input logic             free_i,
    input logic [     31:0] pps_since_i,

    input chan_cfg_t    [NumChan-1:0]                 chan_cfg_i,
    input loop_status_t [NumChan-1:0]                 loop_i,
    input sup_state_e   [NumChan-1:0]                 state_i,
    input rng_result_t                                rng_i,
    input snr_t                                       snr_i,
    input logic         [   DacW-1:0]                 agc_word_i,
    input logic         [NumChan-1:0][CarrPhaseW-1:0] epoch_phase_i,
    input logic                                       epoch_phase_valid_i,

    output rec_word_t rec_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned RecLength = 23;
  localparam int unsigned WordIdxW = 5;
  localparam int unsigned WaitW = 15;
  localparam int unsigned WaitLimit = 16_384;
  localparam int unsigned AgeW = 16;
  localparam int unsigned TickLowW = 32;

  // header flag bits
  localparam int unsigned FlagFree = 0;
  localparam int unsigned FlagAmbiguous = 1;
  localparam int unsigned FlagNoTone = 2;
  localparam int unsigned FlagNoPhase = 3;
  localparam int unsigned FlagSnr = 4;

  typedef struct packed {
    logic signed [FreqW-1:0] freq;
    logic signed [RateW-1:0] rate;
    logic [AgeW-1:0]         age;
    sup_state_e              state;
    loop_mode_e              mode;
    loop_bw_e                bw;
    logic                    freq_lock;
    logic                    phase_lock;
    logic signed [15:0]      lock_metric;
    logic [15:0]             phase_var;
    logic [15:0]             amplitude;
    logic                    snr_ok;
    logic signed [15:0]      snr;
  } loop_snap_t;

  typedef struct packed {
    logic [NumTone-1:0]                 present;
    logic [NumTone-1:0][TonePhaseW-1:0] phase;
    logic [NumTone-1:0][15:0]           amplitude;
    logic                               ambiguous;
    logic [RangeW-1:0]                  range;
  } tone_snap_t;

  // ===========================================================================
  // Epoch snapshot
  // ===========================================================================

  logic [  TimeW-1:0]                 time_q;
  logic [        7:0]                 index_q;
  logic                               free_q;
  logic [       31:0]                 since_q;
  logic [   DacW-1:0]                 agc_q;
  logic                               phase_got_q;
  logic [NumChan-1:0][CarrPhaseW-1:0] phase_q;
  logic [  WaitW-1:0]                 wait_q;
  logic                               timeout;

  assign timeout = (wait_q == WaitW'(WaitLimit));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q      <= '0;
      index_q     <= '0;
      free_q      <= 1'b0;
      since_q     <= '0;
      agc_q       <= '0;
      phase_got_q <= 1'b0;
      phase_q     <= '0;
      wait_q      <= WaitW'(WaitLimit);
    end else if (epoch_i) begin
      time_q      <= epoch_time_i;
      index_q     <= index_i;
      free_q      <= free_i;
      since_q     <= pps_since_i;
      agc_q       <= agc_word_i;
      phase_got_q <= epoch_phase_valid_i;
      phase_q     <= epoch_phase_valid_i ? epoch_phase_i : '0;
      wait_q      <= '0;
    end else begin
      if (epoch_phase_valid_i && !phase_got_q && !timeout) begin
        phase_got_q <= 1'b1;
        phase_q     <= epoch_phase_i;
      end
      if (!timeout) begin
        wait_q <= wait_q + WaitW'(1);
      end
    end
  end

  // ===========================================================================
  // Channel snapshots
  // ===========================================================================

  // The tick time is registered in the epoch cycle and its age is taken in
  // the next, because the loop status arrives late in the cycle. No record
  // word can leave before the age is written.
  logic                                   age_due_q;
  logic       [NumChan-1:0]               pend_q;
  logic       [NumChan-1:0]               rng_got_q;
  logic       [NumChan-1:0]               snr_new_q;
  logic       [NumChan-1:0][        15:0] snr_last_q;
  logic       [NumChan-1:0][TickLowW-1:0] tick_q;
  loop_snap_t [NumChan-1:0]               loop_q;
  tone_snap_t [NumChan-1:0]               tone_q;
  logic       [NumChan-1:0]               ready;
  logic       [NumChan-1:0]               done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_due_q <= 1'b0;
    end else begin
      age_due_q <= epoch_i;
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    logic [TickLowW-1:0] age_full;
    logic                rng_hit;
    logic                snr_hit;

    assign age_full = time_q[TickLowW-1:0] - tick_q[c];
    assign rng_hit  = rng_i.valid && (rng_i.chan == ChanW'(c));
    assign snr_hit  = snr_i.valid && (snr_i.chan == ChanW'(c));
    assign ready[c] = pend_q[c] && (rng_got_q[c] || timeout) && (phase_got_q || timeout);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_q[c]     <= 1'b0;
        rng_got_q[c]  <= 1'b0;
        snr_new_q[c]  <= 1'b0;
        snr_last_q[c] <= '0;
        tick_q[c]     <= '0;
        loop_q[c]     <= '0;
        tone_q[c]     <= '0;
      end else begin
        if (age_due_q) begin
          loop_q[c].age <= (|age_full[TickLowW-1:AgeW]) ? '1 : age_full[AgeW-1:0];
        end

        if (snr_hit) begin
          snr_last_q[c] <= snr_i.snr;
          snr_new_q[c]  <= 1'b1;
        end else if (epoch_i) begin
          snr_new_q[c] <= 1'b0;
        end

        if (epoch_i) begin
          pend_q[c]             <= chan_cfg_i[c].enable;
          rng_got_q[c]          <= 1'b0;
          tone_q[c]             <= '0;
          loop_q[c].freq        <= loop_i[c].freq;
          loop_q[c].rate        <= loop_i[c].rate;
          tick_q[c]             <= loop_i[c].t_tick[TickLowW-1:0];
          loop_q[c].state       <= state_i[c];
          loop_q[c].mode        <= loop_i[c].mode;
          loop_q[c].bw          <= loop_i[c].bw;
          loop_q[c].freq_lock   <= loop_i[c].freq_lock;
          loop_q[c].phase_lock  <= loop_i[c].phase_lock;
          loop_q[c].lock_metric <= loop_i[c].lock_metric;
          loop_q[c].phase_var   <= loop_i[c].phase_var;
          loop_q[c].amplitude   <= loop_i[c].amplitude;
          loop_q[c].snr_ok      <= snr_new_q[c];
          loop_q[c].snr         <= snr_new_q[c] ? snr_last_q[c] : '0;
        end else begin
          if (rng_hit && pend_q[c] && !rng_got_q[c] && !timeout) begin
            rng_got_q[c]        <= 1'b1;
            tone_q[c].present   <= rng_i.present;
            tone_q[c].phase     <= rng_i.phase;
            tone_q[c].amplitude <= rng_i.amplitude;
            tone_q[c].ambiguous <= rng_i.ambiguous;
            tone_q[c].range     <= rng_i.ambiguous ? '0 : rng_i.range;
          end
          if (done[c]) begin
            pend_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Record output
  // ===========================================================================

  logic                       busy_q;
  logic        [   ChanW-1:0] sel_q;
  logic        [WordIdxW-1:0] word_q;
  logic        [   ChanW-1:0] pick;
  logic                       last_word;
  rec_word_t                  rec_q;
  rec_header_t                header;
  logic        [         7:0] flags;
  logic        [   WordW-1:0] data;
  loop_snap_t                 ls;
  tone_snap_t                 ts;
  logic                       no_tone;

  always_comb begin
    pick = '0;
    for (int c = NumChan - 1; c >= 0; c--) begin
      if (ready[c]) begin
        pick = ChanW'(c);
      end
    end
  end

  assign last_word = (word_q == WordIdxW'(RecLength - 1));

  for (genvar c = 0; c < NumChan; c++) begin : g_done
    assign done[c] = busy_q && last_word && (sel_q == ChanW'(c));
  end

  assign ls      = loop_q[sel_q];
  assign ts      = tone_q[sel_q];
  assign no_tone = !rng_got_q[sel_q];

  always_comb begin
    flags                = '0;
    flags[FlagFree]      = free_q;
    flags[FlagAmbiguous] = no_tone || ts.ambiguous;
    flags[FlagNoTone]    = no_tone;
    flags[FlagNoPhase]   = !phase_got_q;
    flags[FlagSnr]       = ls.snr_ok;

    header               = '0;
    header.rtype         = RecMeas;
    header.chan          = sel_q;
    header.length        = 8'(RecLength);
    header.info          = {index_q, flags};

    unique case (word_q)
      5'd0:    data = header;
      5'd2:    data = time_q[31:0];
      5'd3:    data = time_q[63:32];
      5'd4:    data = since_q;
      5'd5:    data = phase_q[sel_q][31:0];
      5'd6:    data = {ls.freq[47:32], phase_q[sel_q][47:32]};
      5'd7:    data = ls.freq[31:0];
      5'd8:    data = ls.rate;
      5'd9: begin
        data = {ls.age, ls.state, ls.mode, ls.bw, ls.freq_lock, ls.phase_lock, ts.present};
      end
      5'd10:   data = {ls.lock_metric, ls.phase_var};
      5'd11:   data = {ls.amplitude, 4'd0, agc_q};
      5'd12:   data = {ls.snr, 16'd0};
      5'd13:   data = ts.phase[0];
      5'd14:   data = ts.phase[1];
      5'd15:   data = ts.phase[2];
      5'd16:   data = ts.phase[3];
      5'd17:   data = ts.phase[4];
      5'd18:   data = {ts.amplitude[1], ts.amplitude[0]};
      5'd19:   data = {ts.amplitude[3], ts.amplitude[2]};
      5'd20:   data = {16'd0, ts.amplitude[4]};
      5'd21:   data = ts.range[31:0];
      5'd22:   data = {16'd0, ts.range[47:32]};
      default: data = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      sel_q  <= '0;
      word_q <= '0;
      rec_q  <= '0;
    end else begin
      rec_q.valid <= busy_q;
      rec_q.last  <= busy_q && last_word;
      rec_q.chan  <= sel_q;
      rec_q.data  <= data;

      if (busy_q) begin
        if (last_word) begin
          busy_q <= 1'b0;
        end
        word_q <= (word_q == '0) ? WordIdxW'(2) : word_q + WordIdxW'(1);
      end else if (|ready) begin
        busy_q <= 1'b1;
        sel_q  <= pick;
        word_q <= '0;
      end
    end
  end

  assign rec_o = rec_q;

  `TG_ASSERT_IMPL(a_epoch_after_records, epoch_i, !(|pend_q) && !busy_q)
  `TG_ASSERT_IMPL(a_age_before_records, age_due_q, !busy_q)
  `TG_ASSERT_IMPL(a_last_is_valid, rec_o.last, rec_o.valid)
  `TG_ASSERT_STABLE(a_chan_stable, rec_o.valid && !$past(rec_o.last), rec_o.chan)
  `TG_ASSERT_KNOWN(a_rec_known, rec_o.valid)

endmodule
