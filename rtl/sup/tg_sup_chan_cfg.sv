// -----------------------------------------------------------------------------
// tg_sup_chan_cfg.sv : supervisor limits derived from the channel setting
// -----------------------------------------------------------------------------

module tg_sup_chan_cfg
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // loop, demodulator and acquisition limits only
    /* verilator lint_off UNUSEDSIGNAL */
    input chan_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic       [      7:0] lc_o,
    output logic                   psk_o,
    output loop_mode_e             phase_mode_o,
    output logic       [TickW-1:0] phase_limit_o,
    output logic       [TickW-1:0] wide_min_o,
    output logic       [TickW-1:0] narrow_min_o,
    output power_law_e             power_law_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // PULL_IN stage limits in ticks
  localparam logic [TickW-1:0] WideMin = TickW'(1024);
  localparam logic [TickW-1:0] NarrowMin = TickW'(1024);
  localparam logic [TickW-1:0] PhaseMax = TickW'(4096);

  // After a line search both FLL stages only hold the detected frequency
  // while timing and the frequency error are confirmed, so they are short.
  localparam logic [TickW-1:0] LineMin = TickW'(256);

  // tg_cloop holds phase_lock low for 256 symbols after COSTAS starts, so the
  // phase stage gets 2^(35 - msb) more ticks, at least 512 symbol periods
  localparam int unsigned SymShift = 35;
  localparam int unsigned SymMsbMin = 16;

  // ===========================================================================
  // Lock count and loop mode
  // ===========================================================================

  assign lc_o         = (cfg_i.loop.lock_count == '0) ? 8'd1 : cfg_i.loop.lock_count;
  assign psk_o        = cfg_i.modulation != ModPm;
  assign phase_mode_o = psk_o ? LoopCostas : LoopPll;

  // ===========================================================================
  // Phase stage limit
  // ===========================================================================

  // leading one of the symbol rate word
  logic [4:0] rate_msb;

  always_comb begin
    rate_msb = '0;
    for (int b = 0; b < SymRateW; b++) begin
      if (cfg_i.demod.sym_rate[b]) begin
        rate_msb = 5'(b);
      end
    end
  end

  logic [TickW-1:0] phase_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_limit_q <= PhaseMax;
    end else if (!psk_o) begin
      phase_limit_q <= PhaseMax;
    end else if (rate_msb <= 5'(SymMsbMin)) begin
      phase_limit_q <= PhaseMax + (TickW'(1) << (SymShift - SymMsbMin));
    end else begin
      phase_limit_q <= PhaseMax + (TickW'(1) << (5'(SymShift) - rate_msb));
    end
  end

  assign phase_limit_o = phase_limit_q;

  // ===========================================================================
  // Power law and FLL stage limits
  // ===========================================================================

  power_law_e power_law_d;
  power_law_e power_law_q;
  logic       line;

  always_comb begin
    power_law_d = PowerX1;
    if (cfg_i.demod.sym_rate >= cfg_i.acq.line_min_rate) begin
      unique case (cfg_i.modulation)
        ModBpsk, ModUqpsk: power_law_d = PowerX2;
        ModQpsk:           power_law_d = PowerX4;
        default:           power_law_d = PowerX1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_law_q <= PowerX1;
    end else begin
      power_law_q <= power_law_d;
    end
  end

  assign power_law_o  = power_law_q;
  assign line         = power_law_q != PowerX1;
  assign wide_min_o   = line ? LineMin : WideMin;
  assign narrow_min_o = line ? LineMin : NarrowMin;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_lock_count, lc_o != '0)
  `TG_ASSERT(a_phase_limit, phase_limit_q >= PhaseMax)
`ifndef FORMAL
  `TG_ASSERT_KNOWN(a_power_law_known, power_law_q)
`endif

endmodule
