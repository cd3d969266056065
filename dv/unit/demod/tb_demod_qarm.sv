// -----------------------------------------------------------------------------
// tb_demod_qarm.sv : UQPSK Q arm under noise, four channels
// -----------------------------------------------------------------------------

module tb_demod_qarm;

  import tg_pkg::*;
  import tg_demod_pkg::*;
  import tb_pkg::*;

  localparam int unsigned ResetCycles = 20;
  localparam int unsigned SymbolSpacing = 4;  // one symbol per slot, channels in turn
  localparam real QAmplitude = 1000.0;

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  localparam longint ClockPeriod = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(ClockPeriod / 2) clk = ~clk;

  initial #1 rst_n = 1'b0;

  tb_watchdog #(.MaxCycles(64'd200_000_000)) u_watchdog (.clk(clk));

  sym_iq_t                             sym;
  chan_cfg_t  [NumChan-1:0]            cfg;
  sup_state_e [NumChan-1:0]            state;
  qsym_t                               qsym;
  logic       [NumChan-1:0][QPosW-1:0] offset;

  tg_demod_qarm u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .sym_i   (sym),
      .cfg_i   (cfg),
      .state_i (state),
      .qsym_o  (qsym),
      .offset_o(offset)
  );

  // ===========================================================================
  // Channels
  // ===========================================================================

  // ratios 2, 2, 4 and 8, Q data started at a different I boundary in each
  int unsigned             ratio_log2 [NumChan] = '{1, 1, 2, 3};
  int unsigned             q_start    [NumChan] = '{1, 0, 3, 5};

  tb_random                rng;
  real                     noise_rms;
  longint                  symbols;
  longint                  settle;
  longint                  cycle;

  longint                  sent       [NumChan];
  real                     q_data     [NumChan];
  longint                  q_sum      [NumChan];
  int                      expected   [NumChan];
  longint                  expected_at[NumChan];
  bit                      pending    [NumChan];
  longint                  checked    [NumChan];
  longint                  changes    [NumChan];
  longint                  wrong_at   [NumChan];
  logic        [QPosW-1:0] last_offset[NumChan];

  // the design counts I symbols from 0, so its offset is the plant's Q start
  function automatic int unsigned true_offset(int c);
    return q_start[c] % (1 << ratio_log2[c]);
  endfunction

  function automatic int round_mean(longint sum, int unsigned log2);
    if (log2 == 0) return int'(sum);
    return int'((sum + (longint'(1) << (log2 - 1))) >>> log2);
  endfunction

  // next I-rate integral of channel c, Q data with Gaussian noise
  function automatic sym_iq_t next_symbol(int c);
    sym_iq_t     value;
    int unsigned ratio;
    int unsigned position;
    real         q_real;
    int          q_int;
    ratio    = 1 << ratio_log2[c];
    position = int'((sent[c] + longint'(ratio) - longint'(q_start[c] % ratio)) % longint'(ratio));
    if (position == 0 || sent[c] == 0) begin
      q_data[c] = rng.chance(0.5) ? QAmplitude : -QAmplitude;
      q_sum[c]  = 0;
    end
    q_real = q_data[c] + noise_rms * rng.gauss();
    q_int  = int'($floor(q_real + 0.5));
    if (q_int > 32767) q_int = 32767;
    if (q_int < -32767) q_int = -32767;
    q_sum[c]    = q_sum[c] + longint'(q_int);

    value       = '0;
    value.valid = 1'b1;
    value.chan  = ChanW'(c);
    value.i     = rng.chance(0.5) ? 16'sd3000 : -16'sd3000;
    value.q     = SymIqW'(q_int);

    // the last integral of a Q symbol, whose mean the design must emit
    if (position == ratio - 1 && sent[c] >= settle) begin
      tb_check(!pending[c], $sformatf(
               "chan %0d: Q symbol %0d before the previous one came out", c, sent[c]));
      expected[c]    = round_mean(q_sum[c], ratio_log2[c]);
      // driven now, so the design sees it in the next cycle
      expected_at[c] = cycle + 1 + longint'(QarmLatency);
      pending[c]     = 1'b1;
    end
    sent[c]++;
    return value;
  endfunction

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  initial begin
    real snr_db;
    rng       = new(64'(tb_seed(7)));
    symbols   = longint'(tb_int_arg("symbols", 400_000));
    settle    = longint'(tb_int_arg("settle", 8192));
    snr_db    = tb_real_arg("q_esn0_db", -4.5);
    noise_rms = QAmplitude / $sqrt(2.0 * $pow(10.0, snr_db / 10.0));
    tb_info(
        $sformatf(
        "Q Es/N0 %.2f dB per I symbol, %0d symbols per channel, settle %0d", snr_db, symbols, settle
        ));

    for (int c = 0; c < NumChan; c++) begin
      cfg[c]                   = '0;
      cfg[c].enable            = 1'b1;
      cfg[c].modulation        = ModUqpsk;
      cfg[c].demod.q_rate_log2 = 3'(ratio_log2[c]);
      state[c]                 = SupTrack;
      sent[c]                  = 0;
      pending[c]               = 1'b0;
      checked[c]               = 0;
      changes[c]               = 0;
      wrong_at[c]              = -1;
      last_offset[c]           = '0;
    end
    sym   = '0;
    cycle = 0;

    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    while (sent[NumChan-1] < symbols) begin
      for (int c = 0; c < NumChan; c++) begin
        sym <= next_symbol(c);
        @(posedge clk);
        sym <= '0;
        repeat (SymbolSpacing - 1) @(posedge clk);
      end
    end
    repeat (32) @(posedge clk);

    for (int c = 0; c < NumChan; c++) begin
      tb_info($sformatf(
              "chan %0d ratio %0d start %0d: offset %0d, %0d changes after settling, %0d Q symbols checked",
              c,
              1 << ratio_log2[c],
              q_start[c],
              offset[c],
              changes[c],
              checked[c]
              ));
      tb_check(int'(offset[c]) == true_offset(c), $sformatf(
               "chan %0d: offset %0d, plant Q start %0d", c, offset[c], true_offset(c)));
      tb_check(changes[c] == 0, $sformatf(
               "chan %0d: offset changed %0d times after settling, first wrong at cycle %0d",
               c,
               changes[c],
               wrong_at[c]
               ));
      tb_check(checked[c] >= (symbols - settle) / longint'(1 << ratio_log2[c]) - 2, $sformatf(
               "chan %0d: %0d Q symbols checked", c, checked[c]));
    end
    tb_finish();
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int c = 0; c < NumChan; c++) begin
        if (sent[c] > settle && offset[c] != last_offset[c]) begin
          changes[c]++;
          if (wrong_at[c] < 0) wrong_at[c] = cycle;
        end
        last_offset[c] = offset[c];
      end

      if (qsym.valid) begin
        int c;
        c = int'(qsym.chan);
        if (pending[c]) begin
          tb_check(cycle == expected_at[c], $sformatf(
                   "chan %0d: Q symbol at cycle %0d, its last I symbol plus the latency is %0d",
                   c,
                   cycle,
                   expected_at[c]
                   ));
          tb_check(int'(qsym.value) == expected[c], $sformatf(
                   "chan %0d: Q symbol %0d, mean of its integrals %0d", c, qsym.value, expected[c]
                   ));
          pending[c] = 1'b0;
          checked[c]++;
        end else if (sent[c] > settle + 16) begin
          tb_error($sformatf("chan %0d: Q symbol at cycle %0d that ends no plant Q symbol", c, cycle
                   ));
        end
      end

      for (int c = 0; c < NumChan; c++) begin
        if (pending[c] && cycle > expected_at[c]) begin
          tb_error($sformatf("chan %0d: no Q symbol at cycle %0d", c, expected_at[c]));
          pending[c] = 1'b0;
        end
      end
    end
  end

endmodule
