// -----------------------------------------------------------------------------
// tg_demod_snr.sv : symbol moments, symbol amplitude and SNR
// -----------------------------------------------------------------------------

module tg_demod_snr
  import tg_pkg::*;
  import tg_demod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sym_iq_t                 sym_i,
    input logic                    epoch_i,
    input logic      [  ChanW-1:0] epoch_chan_i,
    input chan_cfg_t [NumChan-1:0] cfg_i,

    output logic [NumChan-1:0][SymIqW-1:0] amp_o,
    output snr_t                           snr_o
);

  `include "tg_assert.svh"

  logic unused_inputs;
  assign unused_inputs = ^{sym_i, epoch_i, epoch_chan_i, cfg_i};
  assign amp_o         = '0;
  assign snr_o         = '0;

  `TG_ASSERT_KNOWN(a_snr_valid_known, snr_o.valid)

endmodule
