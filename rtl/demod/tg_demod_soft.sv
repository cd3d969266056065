// -----------------------------------------------------------------------------
// tg_demod_soft.sv : digital gain and 8-bit soft symbols
// -----------------------------------------------------------------------------

module tg_demod_soft
  import tg_pkg::*;
  import tg_demod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sym_iq_t                             sym_i,
    input qsym_t                               qsym_i,
    input chan_cfg_t [NumChan-1:0]             cfg_i,
    input logic      [NumChan-1:0][SymIqW-1:0] amp_i,

    output soft_sym_t soft_o
);

  `include "tg_assert.svh"

  logic unused_inputs;
  assign unused_inputs = ^{sym_i, qsym_i, cfg_i, amp_i};
  assign soft_o        = '0;

  `TG_ASSERT_KNOWN(a_soft_valid_known, soft_o.valid)

endmodule
