// -----------------------------------------------------------------------------
// tg_demod_pkg.sv : telemetry path types and latencies
// -----------------------------------------------------------------------------

package tg_demod_pkg;

  import tg_pkg::*;

  // ===========================================================================
  // Latencies
  // ===========================================================================

  localparam int unsigned RotLatency = 8;  // cs_i to pm_o
  localparam int unsigned SubcLatency = 8;  // pm sample to subcarrier-mixed sample

  // ===========================================================================
  // Streams inside the telemetry path
  // ===========================================================================

  // input of the symbol synchronizer, one channel-sample per slot
  typedef struct packed {
    logic                  valid;
    logic [ChanW-1:0]      chan;
    logic                  epoch;
    logic signed [CsW-1:0] re;
    logic signed [CsW-1:0] im;
  } tel_sample_t;

  // one UQPSK Q-arm symbol at the Q rate, in the scale of sym_iq_t
  typedef struct packed {
    logic                     valid;
    logic [ChanW-1:0]         chan;
    logic signed [SymIqW-1:0] value;
  } qsym_t;

endpackage
