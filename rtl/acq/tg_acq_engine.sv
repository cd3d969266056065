// -----------------------------------------------------------------------------
// tg_acq_engine.sv : capture banks, FFT engine and periodogram RAM
// -----------------------------------------------------------------------------

module tg_acq_engine
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // capture writes
    input logic                sample_i,
    input logic                sample_bank_i,
    input logic [FftLog2N-1:0] sample_addr_i,
    input logic [  2*AcqW-1:0] sample_word_i,

    // transform of the bank just filled
    input  logic fft_start_i,
    input  logic fft_first_i,
    input  logic fft_bank_i,
    output logic fft_busy_o,
    output logic fft_done_o,

    // periodogram port of the search, served while the engine is idle
    input  logic                srch_req_i,
    input  logic                srch_we_i,
    input  logic [FftLog2N-1:0] srch_addr_i,
    input  logic [        31:0] srch_wdata_i,
    output logic [        31:0] pgm_rdata_o
);

  `include "tg_assert.svh"

  localparam int unsigned WordW2 = 2 * AcqW;

  logic                              fft_busy;
  logic                              fft_done;

  // ===========================================================================
  // Capture banks
  // ===========================================================================

  logic [         1:0]               bank_req;
  logic [         1:0]               bank_we;
  logic [         1:0][FftLog2N-1:0] bank_addr;
  logic [         1:0][  WordW2-1:0] bank_wdata;
  logic [         1:0][  WordW2-1:0] bank_rdata;
  logic                              fft_bank_req;
  logic                              fft_bank_we;
  logic [FftLog2N-1:0]               fft_bank_addr;
  logic [  WordW2-1:0]               fft_bank_wdata;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      if (fft_busy && (fft_bank_i == 1'(b))) begin
        bank_req[b]   = fft_bank_req;
        bank_we[b]    = fft_bank_we;
        bank_addr[b]  = fft_bank_addr;
        bank_wdata[b] = fft_bank_wdata;
      end else begin
        bank_req[b]   = sample_i && (sample_bank_i == 1'(b));
        bank_we[b]    = 1'b1;
        bank_addr[b]  = sample_addr_i;
        bank_wdata[b] = sample_word_i;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    tg_ram_sp #(
        .Depth(FftN),
        .Width(WordW2)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // ===========================================================================
  // FFT engine and periodogram
  // ===========================================================================

  logic                pgm_req;
  logic                pgm_we;
  logic [FftLog2N-1:0] pgm_addr;
  logic [        31:0] pgm_wdata;
  logic                fft_pgm_req;
  logic                fft_pgm_we;
  logic [FftLog2N-1:0] fft_pgm_addr;
  logic [        31:0] fft_pgm_wdata;

  tg_acq_fft u_fft (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (fft_start_i),
      .first_i     (fft_first_i),
      .busy_o      (fft_busy),
      .done_o      (fft_done),
      .bank_req_o  (fft_bank_req),
      .bank_we_o   (fft_bank_we),
      .bank_addr_o (fft_bank_addr),
      .bank_wdata_o(fft_bank_wdata),
      .bank_rdata_i(bank_rdata[fft_bank_i]),
      .pgm_req_o   (fft_pgm_req),
      .pgm_we_o    (fft_pgm_we),
      .pgm_addr_o  (fft_pgm_addr),
      .pgm_wdata_o (fft_pgm_wdata),
      .pgm_rdata_i (pgm_rdata_o)
  );

  assign pgm_req   = fft_busy ? fft_pgm_req : srch_req_i;
  assign pgm_we    = fft_busy ? fft_pgm_we : srch_we_i;
  assign pgm_addr  = fft_busy ? fft_pgm_addr : srch_addr_i;
  assign pgm_wdata = fft_busy ? fft_pgm_wdata : srch_wdata_i;

  tg_ram_sp #(
      .Depth(FftN),
      .Width(32)
  ) u_pgm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pgm_req),
      .we_i   (pgm_we),
      .addr_i (pgm_addr),
      .wdata_i(pgm_wdata),
      .rdata_o(pgm_rdata_o)
  );

  assign fft_busy_o = fft_busy;
  assign fft_done_o = fft_done;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(SearchWhileIdle_A, srch_req_i, !fft_busy)

endmodule
