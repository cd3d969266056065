// -----------------------------------------------------------------------------
// tg_demod_snr.sv : symbol moments, symbol amplitude and SNR
// -----------------------------------------------------------------------------

module tg_demod_snr
  import tg_pkg::*;
  import tg_demod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sym_iq_t                  sym_i,
    input logic                     epoch_i,
    input logic       [  ChanW-1:0] epoch_chan_i,
    input chan_cfg_t  [NumChan-1:0] cfg_i,
    input sup_state_e [NumChan-1:0] state_i,

    output logic [NumChan-1:0][SymIqW-1:0] amp_o,
    output snr_t                           snr_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned FilterLog2 = 12;  // symbols per time constant, log2
  localparam int unsigned CountW = FilterLog2 + 1;
  localparam int unsigned HoldLog2 = 4;  // symbols after a restart before S is published, log2
  localparam int unsigned ShiftW = $clog2(FilterLog2 + 1);

  localparam int unsigned SquareW = 2 * SymIqW;  // i^2 or q^2
  localparam int unsigned PowerW = 32;  // |y|^2, at most 2^31
  localparam int unsigned PowerHalfW = PowerW / 2;
  localparam int unsigned HalfProdW = 2 * (PowerHalfW + 1);
  localparam int unsigned QuadW = 47;  // |y|^4 / 2^16
  localparam int unsigned SumW = 48;

  localparam int unsigned M2FracW = 12;
  localparam int unsigned M2W = PowerW + M2FracW;
  localparam int unsigned M4W = QuadW;

  // slow unit works on M2 / 2^8 and M4 / 2^16, in which M2^2 and M4 share a scale
  localparam int unsigned MeanW = 24;
  localparam int unsigned MeanShift = M2FracW + 8;
  localparam int unsigned RadW = 48;
  localparam int unsigned RootW = RadW / 2;
  localparam int unsigned RootRemW = RootW + 3;
  localparam int unsigned IterW = $clog2(RootW + 1);
  localparam int unsigned AmpShift = 8;

  localparam int unsigned DbW = 16;
  localparam int unsigned LogLat = 6;
  localparam logic signed [DbW-1:0] SnrMin = 16'sh8000;
  localparam logic signed [DbW-1:0] SnrMax = 16'sh7fff;

  localparam int unsigned RmwDepth = 3;  // read of the means to their write-back

  // ===========================================================================
  // Channel enables
  // ===========================================================================

  logic [NumChan-1:0] enabled;

  for (genvar c = 0; c < NumChan; c++) begin : g_enabled
    assign enabled[c] = cfg_i[c].enable;
  end

  // ===========================================================================
  // |y|^2
  // ===========================================================================

  logic signed [SquareW-1:0] square_i;
  logic signed [SquareW-1:0] square_q;

  tg_mul #(
      .AW    (SymIqW),
      .BW    (SymIqW),
      .Stages(2)
  ) u_mul_i (
      .clk_i(clk_i),
      .a_i  (sym_i.i),
      .b_i  (sym_i.i),
      .p_o  (square_i)
  );

  tg_mul #(
      .AW    (SymIqW),
      .BW    (SymIqW),
      .Stages(2)
  ) u_mul_q (
      .clk_i(clk_i),
      .a_i  (sym_i.q),
      .b_i  (sym_i.q),
      .p_o  (square_q)
  );

  // ===========================================================================
  // Restarts at the entry to PULL_IN and COAST
  // ===========================================================================

  sup_state_e [NumChan-1:0] state_q;
  logic       [NumChan-1:0] state_entry;
  logic       [NumChan-1:0] state_restart;
  logic       [NumChan-1:0] restart_wait_q;
  logic       [NumChan-1:0] symbol_taken;

  // a detection and the end of a fade both change the amplitude, so the next
  // symbol starts the means again as a running mean
  for (genvar c = 0; c < NumChan; c++) begin : g_state_restart
    assign state_entry[c]   = (state_i[c] != state_q[c])
                            && ((state_i[c] == SupPullIn) || (state_i[c] == SupCoast));
    assign state_restart[c] = restart_wait_q[c] || state_entry[c];
    assign symbol_taken[c] = sym_i.valid && (sym_i.chan == ChanW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[c]        <= SupIdle;
        restart_wait_q[c] <= 1'b0;
      end else begin
        state_q[c]        <= state_i[c];
        restart_wait_q[c] <= enabled[c] && state_restart[c] && !symbol_taken[c];
      end
    end
  end

  // symbol tag, stage 1 to the write-back
  localparam int unsigned TagLen = 10;

  logic [   TagLen:1]            tag_valid_q;
  logic [   TagLen:1][ChanW-1:0] tag_chan_q;
  logic [   TagLen:1]            tag_restart_q;
  logic [NumChan-1:0]            timing_seen_q;
  logic                          restart;

  // symbols from before timing lock are not constant-envelope, so the means start again at lock
  assign restart = (sym_i.timing_lock && !timing_seen_q[sym_i.chan]) || state_restart[sym_i.chan];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q   <= '0;
      tag_chan_q    <= '0;
      tag_restart_q <= '0;
    end else begin
      tag_valid_q   <= {tag_valid_q[TagLen-1:1], sym_i.valid && enabled[sym_i.chan]};
      tag_chan_q    <= {tag_chan_q[TagLen-1:1], sym_i.chan};
      tag_restart_q <= {tag_restart_q[TagLen-1:1], restart};
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_timing_seen
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timing_seen_q[c] <= 1'b0;
      end else if (!enabled[c]) begin
        timing_seen_q[c] <= 1'b0;
      end else if (sym_i.valid && (sym_i.chan == ChanW'(c))) begin
        timing_seen_q[c] <= sym_i.timing_lock;
      end
    end
  end

  logic [PowerW-1:0] power3_q;

  always_ff @(posedge clk_i) begin
    power3_q <= PowerW'(square_i) + PowerW'(square_q);
  end

  // each partial product reads the power from its own register, so synthesis
  // keeps the operand registers of the three apart
  logic [PowerW-1:0] power_hh_q;
  logic [PowerW-1:0] power_hl_q;
  logic [PowerW-1:0] power_ll_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    power_hh_q <= PowerW'(square_i) + PowerW'(square_q);
    power_hl_q <= PowerW'(square_i) + PowerW'(square_q);
    power_ll_q <= PowerW'(square_i) + PowerW'(square_q);
  end

  // ===========================================================================
  // |y|^4 from three partial products
  // ===========================================================================

  logic signed [HalfProdW-1:0] prod_hh;
  logic signed [HalfProdW-1:0] prod_hl;
  logic signed [HalfProdW-1:0] prod_ll;

  tg_mul #(
      .AW    (PowerHalfW + 1),
      .BW    (PowerHalfW + 1),
      .Stages(2)
  ) u_mul_hh (
      .clk_i(clk_i),
      .a_i  ({1'b0, power_hh_q[PowerW-1:PowerHalfW]}),
      .b_i  ({1'b0, power_hh_q[PowerW-1:PowerHalfW]}),
      .p_o  (prod_hh)
  );

  tg_mul #(
      .AW    (PowerHalfW + 1),
      .BW    (PowerHalfW + 1),
      .Stages(2)
  ) u_mul_hl (
      .clk_i(clk_i),
      .a_i  ({1'b0, power_hl_q[PowerW-1:PowerHalfW]}),
      .b_i  ({1'b0, power_hl_q[PowerHalfW-1:0]}),
      .p_o  (prod_hl)
  );

  tg_mul #(
      .AW    (PowerHalfW + 1),
      .BW    (PowerHalfW + 1),
      .Stages(2)
  ) u_mul_ll (
      .clk_i(clk_i),
      .a_i  ({1'b0, power_ll_q[PowerHalfW-1:0]}),
      .b_i  ({1'b0, power_ll_q[PowerHalfW-1:0]}),
      .p_o  (prod_ll)
  );

  logic [PowerW-1:0] power4_q;
  logic [PowerW-1:0] power5_q;
  logic [PowerW-1:0] power6_q;
  logic [PowerW-1:0] power7_q;
  logic [SumW-1:0] quad6_q;
  logic [PowerHalfW-1:0] low6_q;
  logic [QuadW-1:0] quad7_q;

  always_ff @(posedge clk_i) begin
    power4_q <= power3_q;
    power5_q <= power4_q;
    power6_q <= power5_q;
    power7_q <= power6_q;
    quad6_q  <= (SumW'(prod_hh) << PowerHalfW) + (SumW'(prod_hl) << 1);
    low6_q   <= prod_ll[PowerW-1:PowerHalfW];
    quad7_q  <= QuadW'(quad6_q + SumW'(low6_q));
  end

  // ===========================================================================
  // Slow means, read-modify-write per symbol
  // ===========================================================================

  logic [NumChan-1:0][   M2W-1:0] m2_q;
  logic [NumChan-1:0][   M4W-1:0] m4_q;
  logic [NumChan-1:0][CountW-1:0] count_q;

  // shift grows with the symbol count, so the first symbols settle as a running mean
  function automatic logic [ShiftW-1:0] gear_shift(logic [CountW-1:0] count);
    logic [ShiftW-1:0] shift;
    shift = '0;
    for (int b = 0; b < CountW; b++) begin
      if (count[b]) begin
        shift = ShiftW'(b + 1);
      end
    end
    if (shift > ShiftW'(FilterLog2)) begin
      shift = ShiftW'(FilterLog2);
    end
    return shift;
  endfunction

  logic        [   M2W-1:0] sel_m2_q;
  logic        [   M4W-1:0] sel_m4_q;
  logic        [ShiftW-1:0] sel_shift_q;
  logic        [PowerW-1:0] sel_x2_q;
  logic        [ QuadW-1:0] sel_x4_q;
  logic signed [     M2W:0] diff2_q;
  logic signed [     M4W:0] diff4_q;
  logic        [   M2W-1:0] base2_q;
  logic        [   M4W-1:0] base4_q;
  logic        [ShiftW-1:0] diff_shift_q;
  logic signed [     M2W:0] step2_q;
  logic signed [     M4W:0] step4_q;
  logic        [   M2W-1:0] base2_hold_q;
  logic        [   M4W-1:0] base4_hold_q;
  logic        [   M2W-1:0] next_m2;
  logic        [   M4W-1:0] next_m4;
  logic                     write_valid;
  logic        [ ChanW-1:0] write_chan;

  always_ff @(posedge clk_i) begin
    sel_m2_q     <= m2_q[tag_chan_q[7]];
    sel_m4_q     <= m4_q[tag_chan_q[7]];
    sel_shift_q  <= tag_restart_q[7] ? '0 : gear_shift(count_q[tag_chan_q[7]]);
    sel_x2_q     <= power7_q;
    sel_x4_q     <= quad7_q;

    diff2_q      <= $signed({1'b0, sel_x2_q, M2FracW'(0)}) - $signed({1'b0, sel_m2_q});
    diff4_q      <= $signed({1'b0, sel_x4_q}) - $signed({1'b0, sel_m4_q});
    base2_q      <= sel_m2_q;
    base4_q      <= sel_m4_q;
    diff_shift_q <= sel_shift_q;

    step2_q      <= diff2_q >>> diff_shift_q;
    step4_q      <= diff4_q >>> diff_shift_q;
    base2_hold_q <= base2_q;
    base4_hold_q <= base4_q;
  end

  assign next_m2     = M2W'($signed({1'b0, base2_hold_q}) + step2_q);
  assign next_m4     = M4W'($signed({1'b0, base4_hold_q}) + step4_q);
  assign write_valid = tag_valid_q[TagLen];
  assign write_chan  = tag_chan_q[TagLen];

  for (genvar c = 0; c < NumChan; c++) begin : g_means
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        m2_q[c]    <= '0;
        m4_q[c]    <= '0;
        count_q[c] <= '0;
      end else if (!enabled[c]) begin
        m2_q[c]    <= '0;
        m4_q[c]    <= '0;
        count_q[c] <= '0;
      end else begin
        if (write_valid && (write_chan == ChanW'(c))) begin
          m2_q[c] <= next_m2;
          m4_q[c] <= next_m4;
        end

        // the entry clears the count at once, so no S of the old means is published after it
        if (state_entry[c]) begin
          count_q[c] <= '0;
        end else if (write_valid && (write_chan == ChanW'(c))) begin
          if (tag_restart_q[TagLen]) begin
            count_q[c] <= CountW'(1);
          end else if (!count_q[c][CountW-1]) begin
            count_q[c] <= count_q[c] + CountW'(1);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Slow unit: S^2 = sqrt(2 M2^2 - M4), S = sqrt(S^2), one channel at a time
  // ===========================================================================

  typedef enum logic [2:0] {
    SlowSelect,
    SlowSquare,
    SlowDiff,
    SlowRoot,
    SlowWrite
  } slow_state_e;

  slow_state_e                     slow_state_q;
  logic        [        ChanW-1:0] slow_chan_q;
  logic        [        IterW-1:0] iter_q;
  logic                            second_root_q;
  logic                            slow_full_q;
  logic        [        MeanW-1:0] mean_q;
  logic        [          M4W-1:0] quad_mean_q;
  logic        [         RadW-1:0] shifted_q;
  logic        [        MeanW-1:0] multiplier_q;
  logic        [         RadW-1:0] mean_square_q;
  logic        [         RadW-1:0] addend_q;
  logic        [         RadW-1:0] radicand_q;
  logic        [     RootRemW-1:0] root_rem_q;
  logic        [        RootW-1:0] root_q;
  logic        [        RootW-1:0] signal_q;
  logic        [     RootRemW-1:0] root_shift;
  logic        [     RootRemW-1:0] root_trial;
  logic                            root_fits;
  logic signed [         RadW-1:0] excess;
  logic        [M2W-MeanShift-1:0] slow_m2;
  logic        [        MeanW-1:0] slow_mean;
  logic                            iter_last;

  assign slow_m2 = m2_q[slow_chan_q][M2W-1:MeanShift];

  // M2 of 2^31 would overflow 2 M2^2, so the top value is clipped
  assign slow_mean  = (slow_m2 >> (MeanW - 1)) != '0 ? {1'b0, {(MeanW - 1) {1'b1}}}
                    : slow_m2[MeanW-1:0];
  assign root_shift = {root_rem_q[RootRemW-3:0], radicand_q[RadW-1-:2]};
  assign root_trial = RootRemW'({root_q, 2'b01});
  assign root_fits = root_shift >= root_trial;
  assign excess = $signed(mean_square_q << 1) - $signed(RadW'(quad_mean_q));
  assign iter_last = iter_q == IterW'(RootW - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slow_state_q  <= SlowSelect;
      slow_chan_q   <= '0;
      iter_q        <= '0;
      second_root_q <= 1'b0;
      slow_full_q   <= 1'b0;
      mean_q        <= '0;
      quad_mean_q   <= '0;
      shifted_q     <= '0;
      multiplier_q  <= '0;
      mean_square_q <= '0;
      addend_q      <= '0;
      radicand_q    <= '0;
      root_rem_q    <= '0;
      root_q        <= '0;
      signal_q      <= '0;
    end else begin
      unique case (slow_state_q)
        SlowSelect: begin
          mean_q        <= slow_mean;
          shifted_q     <= RadW'(slow_mean);
          multiplier_q  <= slow_mean;
          quad_mean_q   <= m4_q[slow_chan_q];
          slow_full_q   <= count_q[slow_chan_q][CountW-1:HoldLog2] != '0;
          iter_q        <= '0;
          mean_square_q <= '0;
          addend_q      <= slow_mean[0] ? RadW'(slow_mean) : '0;
          slow_state_q  <= SlowSquare;
        end
        SlowSquare: begin
          // the addend is gated a cycle ahead, so the adder feeds the register alone
          mean_square_q <= mean_square_q + addend_q;
          addend_q      <= multiplier_q[1] ? shifted_q << 1 : '0;
          shifted_q     <= shifted_q << 1;
          multiplier_q  <= multiplier_q >> 1;
          iter_q        <= iter_q + IterW'(1);
          if (iter_q == IterW'(MeanW - 1)) begin
            slow_state_q <= SlowDiff;
          end
        end
        SlowDiff: begin
          radicand_q    <= excess[RadW-1] ? '0 : excess;
          root_rem_q    <= '0;
          root_q        <= '0;
          iter_q        <= '0;
          second_root_q <= 1'b0;
          slow_state_q  <= SlowRoot;
        end
        SlowRoot: begin
          radicand_q <= radicand_q << 2;
          root_rem_q <= root_fits ? root_shift - root_trial : root_shift;
          root_q     <= {root_q[RootW-2:0], root_fits};
          iter_q     <= iter_q + IterW'(1);
          if (iter_last) begin
            iter_q <= '0;
            if (!second_root_q) begin
              signal_q      <= {root_q[RootW-2:0], root_fits};
              radicand_q    <= RadW'({root_q[RootW-2:0], root_fits}) << AmpShift;
              root_rem_q    <= '0;
              root_q        <= '0;
              second_root_q <= 1'b1;
            end else begin
              slow_state_q <= SlowWrite;
            end
          end
        end
        SlowWrite: begin
          slow_chan_q  <= slow_chan_q + ChanW'(1);
          slow_state_q <= SlowSelect;
        end
        default: begin
          slow_state_q <= SlowSelect;
        end
      endcase
    end
  end

  // ===========================================================================
  // Per-channel results
  // ===========================================================================

  logic [NumChan-1:0][MeanW-1:0] signal_pwr_q;
  logic [NumChan-1:0][MeanW-1:0] total_pwr_q;
  logic [NumChan-1:0]            ready_q;
  logic [NumChan-1:0]            has_symbols_q;
  logic                          slow_write;
  logic [NumChan-1:0]            publish;

  assign slow_write = slow_state_q == SlowWrite;

  for (genvar c = 0; c < NumChan; c++) begin : g_results
    // a restart holds S until the new means have taken 2^HoldLog2 symbols, at the select and now
    assign publish[c] = slow_write && (slow_chan_q == ChanW'(c)) && slow_full_q
                      && (count_q[c][CountW-1:HoldLog2] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        amp_o[c]        <= '0;
        signal_pwr_q[c] <= '0;
        total_pwr_q[c]  <= '0;
        ready_q[c]      <= 1'b0;
      end else if (!enabled[c]) begin
        amp_o[c]        <= '0;
        signal_pwr_q[c] <= '0;
        total_pwr_q[c]  <= '0;
        ready_q[c]      <= 1'b0;
      end else if (state_entry[c]) begin
        amp_o[c] <= '0;
      end else if (publish[c]) begin
        amp_o[c]        <= root_q[SymIqW-1:0];
        signal_pwr_q[c] <= signal_q;
        total_pwr_q[c]  <= mean_q;
        ready_q[c]      <= 1'b1;
      end
    end

    // a symbol in the epoch's own cycle ended before the epoch, so the clear wins
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        has_symbols_q[c] <= 1'b0;
      end else if (!enabled[c]) begin
        has_symbols_q[c] <= 1'b0;
      end else if (epoch_i && (epoch_chan_i == ChanW'(c))) begin
        has_symbols_q[c] <= 1'b0;
      end else if (sym_i.valid && (sym_i.chan == ChanW'(c))) begin
        has_symbols_q[c] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Epoch: SNR in dB from two logarithms
  // ===========================================================================

  logic                    epoch_valid_q;
  logic        [ChanW-1:0] epoch_chan_q;
  logic        [MeanW-1:0] epoch_signal_q;
  logic        [MeanW-1:0] epoch_total_q;
  logic                    log_valid_q;
  logic        [ChanW-1:0] log_chan_in_q;
  logic        [MeanW-1:0] log_signal_q;
  logic        [MeanW-1:0] log_noise_q;
  logic                    log_signal_zero_q;
  logic                    log_noise_zero_q;
  logic signed [  MeanW:0] noise;

  assign noise = $signed({1'b0, epoch_total_q}) - $signed({1'b0, epoch_signal_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_valid_q <= 1'b0;
      log_valid_q   <= 1'b0;
    end else begin
      epoch_valid_q  <= epoch_i && enabled[epoch_chan_i] && ready_q[epoch_chan_i]
                   && (has_symbols_q[epoch_chan_i] || (sym_i.valid && (sym_i.chan == epoch_chan_i)));
      log_valid_q <= epoch_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    epoch_chan_q      <= epoch_chan_i;
    epoch_signal_q    <= signal_pwr_q[epoch_chan_i];
    epoch_total_q     <= total_pwr_q[epoch_chan_i];
    log_chan_in_q     <= epoch_chan_q;
    log_signal_q      <= epoch_signal_q;
    log_noise_q       <= noise[MeanW] ? '0 : noise[MeanW-1:0];
    log_signal_zero_q <= epoch_signal_q == '0;
    log_noise_zero_q  <= noise[MeanW] || (noise == '0);
  end

  logic                  db_valid_signal;
  logic                  db_valid_noise;
  logic signed [DbW-1:0] db_signal;
  logic signed [DbW-1:0] db_noise;

  // the block offset of the dBFS scale is the same in both, so it cancels
  tg_front_log2 #(
      .SumW(MeanW)
  ) u_log_signal (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (log_valid_q),
      .sum_i       (log_signal_q),
      .block_log2_i(5'd8),
      .valid_o     (db_valid_signal),
      .power_db_o  (db_signal)
  );

  tg_front_log2 #(
      .SumW(MeanW)
  ) u_log_noise (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (log_valid_q),
      .sum_i       (log_noise_q),
      .block_log2_i(5'd8),
      .valid_o     (db_valid_noise),
      .power_db_o  (db_noise)
  );

  logic [LogLat-1:0][ChanW-1:0] log_chan_q;
  logic [LogLat-1:0]            log_signal_zero_pipe_q;
  logic [LogLat-1:0]            log_noise_zero_pipe_q;

  always_ff @(posedge clk_i) begin
    log_chan_q             <= {log_chan_q[LogLat-2:0], log_chan_in_q};
    log_signal_zero_pipe_q <= {log_signal_zero_pipe_q[LogLat-2:0], log_signal_zero_q};
    log_noise_zero_pipe_q  <= {log_noise_zero_pipe_q[LogLat-2:0], log_noise_zero_q};
  end

  logic signed [DbW:0] db_diff;

  assign db_diff = (DbW + 1)'(db_signal) - (DbW + 1)'(db_noise);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snr_o <= '0;
    end else begin
      snr_o.valid <= db_valid_signal;
      snr_o.chan  <= log_chan_q[LogLat-1];
      if (log_signal_zero_pipe_q[LogLat-1]) begin
        snr_o.snr <= SnrMin;
      end else if (log_noise_zero_pipe_q[LogLat-1] || db_diff > (DbW + 1)'(SnrMax)) begin
        snr_o.snr <= SnrMax;
      end else if (db_diff < (DbW + 1)'(SnrMin)) begin
        snr_o.snr <= SnrMin;
      end else begin
        snr_o.snr <= db_diff[DbW-1:0];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_inputs;
  assign unused_inputs = ^{
    sym_i.timing_lock,
    sym_i.h1_i,
    sym_i.h1_q,
    sym_i.h2_i,
    sym_i.h2_q,
    sym_i.t_end,
    db_valid_noise,
    prod_hh[HalfProdW-1:PowerW],
    prod_hl[HalfProdW-1:PowerW],
    prod_ll[HalfProdW-1:PowerW],
    prod_ll[PowerHalfW-1:0],
    square_i[SquareW-1],
    square_q[SquareW-1]
  };

  `TG_ASSERT_KNOWN(a_snr_valid_known, snr_o.valid)
  `TG_ASSERT(a_power_copies, {power_hh_q, power_hl_q, power_ll_q} == {3{power3_q}})
  `TG_ASSERT_KNOWN(a_amp_known, amp_o)
  `TG_ASSERT_IMPL(a_logs_together, db_valid_signal, db_valid_noise)
  `TG_ASSERT_IMPL(
      a_means_no_overlap, tag_valid_q[7],
      !(tag_valid_q[8] && tag_chan_q[8] == tag_chan_q[7]) && !(tag_valid_q[9] && tag_chan_q[9] == tag_chan_q[7]) && !(tag_valid_q[10] && tag_chan_q[10] == tag_chan_q[7]))
  `TG_ASSERT_IMPL(a_root_remainder, slow_state_q == SlowRoot,
                  root_rem_q <= RootRemW'({root_q, 1'b0}))
  `TG_ASSERT_INIT(a_rmw_depth, RmwDepth == TagLen - 7)
  `TG_ASSERT_NEXT(
      a_restart_count,
      write_valid && tag_restart_q[TagLen] && enabled[write_chan] && !state_entry[write_chan],
      count_q[$past(write_chan)] == CountW'(1))

endmodule
