// -----------------------------------------------------------------------------
// tg_acq_pkg.sv : acquisition search widths and setup record
// -----------------------------------------------------------------------------

package tg_acq_pkg;

  import tg_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned AcqPosW = 14;  // signed bin positions
  localparam int unsigned AcqTemplateW = 11;  // template width in bins
  localparam int unsigned AcqNumPos = 4 * NumTone + 5;  // pattern test positions
  localparam int unsigned AcqStampW = 24;  // look start in 16,384-cycle steps

  // ===========================================================================
  // Search setup of the served channel, offsets in bins after the power law
  // ===========================================================================

  typedef struct packed {
    logic signed [AcqPosW-1:0]                    nominal;
    logic [AcqPosW-1:0]                           window;
    logic [NumChan-1:0]                           partner_valid;
    logic [NumChan-1:0][AcqPosW-1:0]              partner;
    logic [NumChan-1:0]                           claim_valid;
    logic [NumChan-1:0][AcqPosW-1:0]              claim;
    logic [NumChan-1:0][NumTone-1:0]              claim_tone_valid;
    logic [NumChan-1:0][NumTone-1:0][AcqPosW-1:0] claim_tone;
    logic [NumTone-1:0]                           tone_valid;
    logic [NumTone-1:0][AcqPosW-1:0]              tone;
    logic                                         template_mode;
    logic [AcqTemplateW-1:0]                      width;
    logic [3:0]                                   width_log;
  } acq_setup_t;

  // one M-window entry
  typedef struct packed {
    logic signed [NcoFreqW-1:0] freq;
    logic [AcqStampW-1:0]       stamp;
  } acq_entry_t;

endpackage
