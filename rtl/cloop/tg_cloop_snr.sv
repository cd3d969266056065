// -----------------------------------------------------------------------------
// tg_cloop_snr.sv : noise share and decision-directed slope correction
// -----------------------------------------------------------------------------

module tg_cloop_snr
  import tg_pkg::*;
  import tg_cloop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    power_valid_i,
    input logic        [ChanW-1:0] power_chan_i,
    input logic signed [UnitW-1:0] power_i,

    input logic [ChanW-1:0] query_chan_i,

    output logic [SnrGainW-1:0] bpsk_o,
    output logic [SnrGainW-1:0] qpsk_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned StateW = 28;  // Q6.21
  localparam int unsigned StateShift = 10;  // Q6.11 input to state
  localparam int unsigned PowerShift = 10;  // symbols 2^10
  localparam int unsigned FillW = 10;
  localparam int unsigned ExcessShift = 14;  // steps of 1/128

  localparam logic signed [StateW-1:0] One = StateW'(2 ** 21);

  // ===========================================================================
  // Mean |y|^2 per channel
  // ===========================================================================

  // Mean |y|^2 over S^2 is 1 + 1/rho, so its excess over one is the noise
  // share. It is kept through loads because it does not depend on the carrier.
  logic signed [NumChan-1:0][StateW-1:0] power_q;
  logic        [NumChan-1:0][ FillW-1:0] fill_q;
  logic signed [   StateW:0]             diff_q;
  logic                                  valid_q;
  logic        [  ChanW-1:0]             chan_q;
  logic signed [ StateW-1:0]             step;

  always_ff @(posedge clk_i) begin
    diff_q <= (StateW + 1)'(power_i) * (StateW + 1)'(2 ** StateShift) - (StateW + 1)'($signed(
        power_q[power_chan_i]
    ));
    chan_q <= power_chan_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= power_valid_i;
    end
  end

  assign step = StateW'(diff_q >>> gear(GearCountW'(fill_q[chan_q]), 4'(PowerShift)));

  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        power_q[c] <= '0;
        fill_q[c]  <= '0;
      end else if (valid_q && chan_q == ChanW'(c)) begin
        power_q[c] <= $signed(power_q[c]) + step;
        if (fill_q[c] != '1) begin
          fill_q[c] <= fill_q[c] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Slope table
  // ===========================================================================

  logic signed [  StateW-1:0] excess;
  logic        [ SnrIdxW-1:0] index_q;
  logic        [SnrGainW-1:0] bpsk;
  logic        [SnrGainW-1:0] qpsk;

  assign excess = $signed(power_q[query_chan_i]) - One;

  always_ff @(posedge clk_i) begin
    if (excess < 0) begin
      index_q <= '0;
    end else if ((excess >>> ExcessShift) > StateW'(2 ** SnrIdxW - 1)) begin
      index_q <= '1;
    end else begin
      index_q <= SnrIdxW'(excess >>> ExcessShift);
    end
    bpsk_o <= bpsk;
    qpsk_o <= qpsk;
  end

  tg_cloop_snr_rom u_rom (
      .index_i(index_q),
      .bpsk_o (bpsk),
      .qpsk_o (qpsk)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(a_valid_known, valid_q)
  `TG_ASSERT(a_gain_floor, $isunknown(bpsk_o)
             || (bpsk_o >= SnrGainW'(4096) && qpsk_o >= SnrGainW'(2896)))

endmodule
