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
  localparam int unsigned TelDelay = RotLatency + SubcLatency + 1;  // cs_i to synchronizer input
  localparam int unsigned SyncLatency = 13;  // synchronizer input to sym_o
  localparam int unsigned QarmLatency = 5;  // sym_o to qsym_o

  // ===========================================================================
  // Select copies
  // ===========================================================================

  localparam int unsigned SubcSelCopies = 4;  // one-hot channel, subcarrier NCO read
  localparam int unsigned SymSelCopies = 4;  // one-hot channel of sym_o

  // ===========================================================================
  // Symbol synchronizer
  // ===========================================================================

  localparam int unsigned SymPhaseW = 48;  // half-symbol phase, Q0.48
  localparam int unsigned SymPhaseExt = SymPhaseW - SymRateW;
  localparam int unsigned LeadW = 5;  // leading-one position of a rate word
  localparam int unsigned RateLeadMin = 18;  // words below 2^18 leave the channel idle
  localparam int unsigned RateLeadMax = 28;  // words at or above 2^29 leave it idle
  localparam int unsigned RecipW = 17;  // reciprocal of the rate mantissa, Q1.16
  localparam int unsigned MantW = 17;  // rate mantissa, [2^16, 2^17)
  localparam int unsigned FracW = 16;  // boundary fraction, Q0.16
  localparam int unsigned HalfW = SymIqW - 1;  // half-symbol integral
  localparam int unsigned QPosW = 3;  // UQPSK Q positions, 2^3 at most

  typedef enum logic [1:0] {
    DivLoad  = 2'd0,
    DivNorm  = 2'd1,
    DivStep  = 2'd2,
    DivWrite = 2'd3
  } div_state_e;

  // ===========================================================================
  // Streams inside the telemetry path
  // ===========================================================================

  // input of the symbol synchronizer, one channel-sample per slot
  typedef cs_sample_t tel_sample_t;

  // one UQPSK Q-arm symbol at the Q rate, in the scale of sym_iq_t
  typedef struct packed {
    logic                     valid;
    logic [ChanW-1:0]         chan;
    logic signed [SymIqW-1:0] value;
  } qsym_t;

endpackage
