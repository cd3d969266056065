// -----------------------------------------------------------------------------
// tg_demod_subc.sv : PSK subcarrier loop on the PM output
// -----------------------------------------------------------------------------

module tg_demod_subc
  import tg_pkg::*;
  import tg_demod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pm_sample_t               pm_i,
    input chan_cfg_t  [NumChan-1:0] cfg_i,
    input sym_iq_t                  sym_i,

    output tel_sample_t               tel_o,
    output logic        [NumChan-1:0] lock_o
);

  `include "tg_assert.svh"

  logic unused_inputs;
  assign unused_inputs = ^{pm_i, cfg_i, sym_i};
  assign tel_o         = '0;
  assign lock_o        = '0;

  `TG_ASSERT_KNOWN(a_tel_valid_known, tel_o.valid)

endmodule
