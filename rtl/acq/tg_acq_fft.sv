// -----------------------------------------------------------------------------
// tg_acq_fft.sv : in-place FFT sequencer and periodogram accumulation
// -----------------------------------------------------------------------------

module tg_acq_fft
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic start_i,
    input  logic first_i,
    output logic busy_o,
    output logic done_o,

    // bank just filled
    output logic                bank_req_o,
    output logic                bank_we_o,
    output logic [FftLog2N-1:0] bank_addr_o,
    output logic [  2*AcqW-1:0] bank_wdata_o,
    input  logic [  2*AcqW-1:0] bank_rdata_i,

    // periodogram
    output logic                pgm_req_o,
    output logic                pgm_we_o,
    output logic [FftLog2N-1:0] pgm_addr_o,
    output logic [        31:0] pgm_wdata_o,
    input  logic [        31:0] pgm_rdata_i
);

  `include "tg_assert.svh"

  localparam int unsigned NumStage = FftLog2N / 2;
  localparam int unsigned StageW = $clog2(NumStage);
  localparam int unsigned BflyW = FftLog2N - 2;
  localparam int unsigned SlotW = BflyW + 1;
  localparam int unsigned LastSlot = 1 << BflyW;
  localparam int unsigned PhaseW = 3;
  localparam int unsigned PgmW = 32;
  localparam int unsigned SquareW = 2 * AcqW;
  localparam int unsigned PowerW = SquareW + 1;
  localparam int unsigned AccW = PgmW + 2;
  localparam int unsigned PgmPipe = 5;

  typedef enum logic [1:0] {
    FftIdle,
    FftStage,
    FftPower,
    FftDrain
  } fft_state_e;

  // ===========================================================================
  // Address helpers
  // ===========================================================================

  // address of word m of butterfly b in stage s
  function automatic logic [FftLog2N-1:0] word_addr(logic [StageW-1:0] stage,
                                                    logic [BflyW-1:0] bfly, logic [1:0] m);
    logic [FftLog2N-1:0] addr;
    addr = '0;
    for (int s = 0; s < NumStage; s++) begin
      if (stage == StageW'(s)) begin
        for (int i = 0; i < FftLog2N; i++) begin
          if (i < 2 * (NumStage - 1 - s)) begin
            addr[i] = bfly[i];
          end else if (i < 2 * (NumStage - 1 - s) + 2) begin
            addr[i] = m[i-2*(NumStage-1-s)];
          end else begin
            addr[i] = bfly[i-2];
          end
        end
      end
    end
    return addr;
  endfunction

  // twiddle base (b mod L) * 4^s
  function automatic logic [BflyW-1:0] twiddle_base(logic [StageW-1:0] stage,
                                                    logic [BflyW-1:0] bfly);
    logic [BflyW-1:0] base;
    base = '0;
    for (int s = 0; s < NumStage; s++) begin
      if (stage == StageW'(s)) begin
        for (int i = 0; i < BflyW; i++) begin
          if (i >= 2 * s) begin
            base[i] = bfly[i-2*s];
          end
        end
      end
    end
    return base;
  endfunction

  function automatic logic [FftLog2N-1:0] digit_reverse(logic [FftLog2N-1:0] addr);
    logic [FftLog2N-1:0] bin;
    for (int d = 0; d < NumStage; d++) begin
      bin[2*d+:2] = addr[2*(NumStage-1-d)+:2];
    end
    return bin;
  endfunction

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  fft_state_e              state_d;
  fft_state_e              state_q;
  logic       [StageW-1:0] stage_q;
  logic       [ SlotW-1:0] slot_q;
  logic       [PhaseW-1:0] phase_q;
  logic       [FftLog2N:0] power_count_q;
  logic       [       3:0] drain_q;
  logic                    first_q;
  logic                    done_q;
  logic       [ BflyW-1:0] twiddle_base_q;

  logic                    stage_last_cycle;
  logic                    power_last_read;

  assign stage_last_cycle = (state_q == FftStage) && (slot_q == SlotW'(LastSlot))
                          && (phase_q == '1);
  assign power_last_read = (state_q == FftPower) && (power_count_q == {{FftLog2N{1'b1}}, 1'b0});

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FftIdle: begin
        if (start_i) begin
          state_d = FftStage;
        end
      end
      FftStage: begin
        if (stage_last_cycle && (stage_q == StageW'(NumStage - 1))) begin
          state_d = FftPower;
        end
      end
      FftPower: begin
        if (power_last_read) begin
          state_d = FftDrain;
        end
      end
      default: begin
        if (drain_q == 4'(PgmPipe)) begin
          state_d = FftIdle;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= FftIdle;
      stage_q        <= '0;
      slot_q         <= '0;
      phase_q        <= '0;
      power_count_q  <= '0;
      drain_q        <= '0;
      first_q        <= 1'b0;
      done_q         <= 1'b0;
      twiddle_base_q <= '0;
    end else begin
      state_q <= state_d;
      done_q  <= (state_q == FftDrain) && (state_d == FftIdle);

      if (start_i && (state_q == FftIdle)) begin
        first_q <= first_i;
        stage_q <= '0;
        slot_q  <= '0;
        phase_q <= '0;
      end else if (state_q == FftStage) begin
        phase_q <= phase_q + 1'b1;
        if (phase_q == '1) begin
          twiddle_base_q <= twiddle_base(stage_q, slot_q[BflyW-1:0]);
          if (slot_q == SlotW'(LastSlot)) begin
            slot_q  <= '0;
            stage_q <= stage_q + 1'b1;
          end else begin
            slot_q <= slot_q + 1'b1;
          end
        end
      end

      if (state_q == FftPower) begin
        power_count_q <= power_count_q + 1'b1;
      end else begin
        power_count_q <= '0;
      end

      if (state_q == FftDrain) begin
        drain_q <= drain_q + 1'b1;
      end else begin
        drain_q <= '0;
      end
    end
  end

  // ===========================================================================
  // Butterfly schedule
  // ===========================================================================

  // Phases 0-3 read butterfly slot, phases 4-7 write butterfly slot - 1.
  logic                     stage_read;
  logic                     stage_write;
  logic [         1:0]      read_word;
  logic [         1:0]      write_word;
  logic [   BflyW-1:0]      write_bfly;
  logic [         1:0][2:0] read_pipe_q;
  logic [FftLog2N-1:0]      exponent;
  logic [         1:0]      rotate_word;
  logic [  2*AcqW-1:0]      bfly_result;

  assign read_word   = phase_q[1:0];
  assign write_word  = phase_q[1:0];
  assign write_bfly  = BflyW'(slot_q - 1'b1);
  assign stage_read  = (state_q == FftStage) && !phase_q[2] && (slot_q != SlotW'(LastSlot));
  assign stage_write = (state_q == FftStage) && phase_q[2] && (slot_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pipe_q <= '0;
    end else begin
      read_pipe_q[0] <= {stage_read, read_word};
      read_pipe_q[1] <= read_pipe_q[0];
    end
  end

  // exponent m * t for the word entering the rotator next cycle
  always_comb begin
    rotate_word = phase_q[1:0];
    unique case (phase_q)
      3'd0:    exponent = FftLog2N'(twiddle_base_q);
      3'd1:    exponent = FftLog2N'(twiddle_base_q) << 1;
      3'd2:    exponent = (FftLog2N'(twiddle_base_q) << 1) + FftLog2N'(twiddle_base_q);
      default: exponent = '0;
    endcase
  end

  tg_acq_bfly u_bfly (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (read_pipe_q[1][2]),
      .load_sel_i  (read_pipe_q[1][1:0]),
      .load_data_i (bank_rdata_i),
      .layer1_i    ((state_q == FftStage) && (phase_q == 3'd6)),
      .layer2_i    ((state_q == FftStage) && (phase_q == 3'd7)),
      .exponent_i  (exponent),
      .rotate_sel_i(rotate_word),
      .result_o    (bfly_result)
  );

  // ===========================================================================
  // Periodogram accumulation
  // ===========================================================================

  // Even cycles read bank word and bin, odd cycles write the bin back.
  logic                                     power_read;
  logic        [FftLog2N-1:0]               power_addr;
  logic        [ PgmPipe-1:0]               power_valid_q;
  logic        [ PgmPipe-1:0][FftLog2N-1:0] power_bin_q;
  logic signed [ SquareW-1:0]               square_re_q;
  logic signed [ SquareW-1:0]               square_im_q;
  logic        [    PgmW-1:0]               old_q;
  logic        [    PgmW-1:0]               old_d_q;
  logic        [  PowerW-1:0]               power_q;
  logic        [    PgmW-1:0]               acc_q;
  logic signed [    AcqW-1:0]               bin_re;
  logic signed [    AcqW-1:0]               bin_im;
  logic        [    AccW-1:0]               acc_sum;

  assign power_addr = power_count_q[FftLog2N:1];
  assign power_read = (state_q == FftPower) && !power_count_q[0];
  assign bin_re     = bank_rdata_i[2*AcqW-1:AcqW];
  assign bin_im     = bank_rdata_i[AcqW-1:0];
  assign acc_sum    = AccW'(old_d_q) + AccW'(power_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= '0;
    end else begin
      power_valid_q <= {power_valid_q[PgmPipe-2:0], power_read};
    end
  end

  always_ff @(posedge clk_i) begin
    power_bin_q <= {power_bin_q[PgmPipe-2:0], digit_reverse(power_addr)};
    square_re_q <= bin_re * bin_re;
    square_im_q <= bin_im * bin_im;
    old_q       <= first_q ? '0 : pgm_rdata_i;
    power_q     <= PowerW'(unsigned'(square_re_q)) + PowerW'(unsigned'(square_im_q));
    old_d_q     <= old_q;
    acc_q       <= (acc_sum > AccW'({PgmW{1'b1}})) ? {PgmW{1'b1}} : acc_sum[PgmW-1:0];
  end

  // ===========================================================================
  // RAM ports
  // ===========================================================================

  always_comb begin
    bank_req_o   = 1'b0;
    bank_we_o    = 1'b0;
    bank_addr_o  = '0;
    bank_wdata_o = bfly_result;
    if (stage_read) begin
      bank_req_o  = 1'b1;
      bank_addr_o = word_addr(stage_q, slot_q[BflyW-1:0], read_word);
    end else if (stage_write) begin
      bank_req_o  = 1'b1;
      bank_we_o   = 1'b1;
      bank_addr_o = word_addr(stage_q, write_bfly, write_word);
    end else if (power_read) begin
      bank_req_o  = 1'b1;
      bank_addr_o = power_addr;
    end
  end

  always_comb begin
    pgm_req_o   = 1'b0;
    pgm_we_o    = 1'b0;
    pgm_addr_o  = '0;
    pgm_wdata_o = acc_q;
    if (power_read) begin
      pgm_req_o  = 1'b1;
      pgm_addr_o = digit_reverse(power_addr);
    end else if (power_valid_q[PgmPipe-1]) begin
      pgm_req_o  = 1'b1;
      pgm_we_o   = 1'b1;
      pgm_addr_o = power_bin_q[PgmPipe-1];
    end
  end

  assign busy_o = (state_q != FftIdle);
  assign done_o = done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(StartWhenIdle_A, start_i, state_q == FftIdle)
  `TG_ASSERT_IMPL(PgmPortFree_A, power_read, !power_valid_q[PgmPipe-1])
  `TG_ASSERT_IMPL(BankOneAccess_A, stage_read, !stage_write)
  `TG_ASSERT_KNOWN(StateKnown_A, state_q)

endmodule
