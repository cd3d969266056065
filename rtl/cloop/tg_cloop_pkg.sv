// -----------------------------------------------------------------------------
// tg_cloop_pkg.sv : loop engine widths and table types
// -----------------------------------------------------------------------------

package tg_cloop_pkg;

  import tg_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned IntW = 48;  // frequency and rate integrators
  localparam int unsigned RateFracW = 16;  // rate fraction bits
  localparam int unsigned ErrW = 18;  // discriminator output, rad Q4.13
  localparam int unsigned MantW = 17;  // gain mantissa, unsigned
  localparam int unsigned ShiftW = 6;
  localparam int unsigned Sum8W = LoopW + 3;
  localparam int unsigned Sum32W = LoopW + 5;
  localparam int unsigned ProdW = 2 * LoopW;
  localparam int unsigned LagW = ProdW + 1;
  localparam int unsigned LeadW = 6;  // leading-one position of a filter value
  localparam int unsigned RecipIdxW = 8;
  localparam int unsigned RecipW = 17;
  localparam int unsigned UnitW = 18;  // normalized symbol terms
  localparam int unsigned SnrIdxW = 8;  // noise share 1/rho, steps of 1/128
  localparam int unsigned SnrGainW = 17;  // Q5.12
  localparam int unsigned PsiW = 32;  // phase deviation, cycles Q4.28
  localparam int unsigned HistDepth = 16;
  localparam int unsigned HistW = 4;
  localparam int unsigned AgeW = 13;  // ticks, up to 4096
  localparam int unsigned MetricW = 16;  // Q1.14
  localparam int unsigned BlockW = 8;  // tick counter, 256 ticks
  localparam int unsigned SymStateW = 28;  // symbol filter states, Q8.19
  localparam int unsigned SymFillW = 10;  // symbol filter fill counters
  localparam int unsigned SymLagShift = 8;  // lag filter, 2^8 symbols
  localparam int unsigned SymLockShift = 9;  // lock filter, 2^9 symbols

  // ===========================================================================
  // Schedule, cycles after the sample register
  // ===========================================================================

  localparam int unsigned CycNco = 62;  // nco_o valid one cycle later
  localparam int unsigned CycLast = 63;

  // ===========================================================================
  // Table entries
  // ===========================================================================

  typedef struct packed {
    logic [MantW-1:0]  mant;
    logic [ShiftW-1:0] shift;
  } gain_entry_t;

  typedef struct packed {
    gain_entry_t k1;  // proportional, word only
    gain_entry_t k2;  // frequency integrator
    gain_entry_t k3;  // rate integrator
  } gain_t;

  typedef struct packed {
    logic [4:0]  smooth;  // alpha-beta smoother alpha = 2^-smooth
    logic [4:0]  leak;    // phase deviation leak
    logic [3:0]  lock;    // lock metric filter, per 32-tick block
    logic [15:0] settle;  // least ticks before the next narrowing step
  } shift_t;

  // normalizer of one power estimate
  typedef struct packed {
    logic [LeadW-1:0]  lead;   // leading-one position
    logic [RecipW-1:0] recip;  // 2^16 / mantissa
    logic [RecipW-1:0] rsqrt;  // 2^16 / sqrt(mantissa * 2^odd)
  } norm_t;

  // one normalized symbol-rate discriminator term, rad Q4.13
  typedef struct packed {
    logic                   valid;
    logic [ChanW-1:0]       chan;
    loop_mode_e             mode;
    logic signed [ErrW-1:0] value;
  } sym_contrib_t;

  // ===========================================================================
  // Loop state of one channel
  // ===========================================================================

  typedef struct packed {
    logic signed [IntW-1:0] freq;
    logic signed [IntW-1:0] rate;
    logic signed [IntW-1:0] fs;
    logic signed [IntW-1:0] rs;
    logic signed [PsiW-1:0] psi;
    loop_mode_e             mode;
    loop_bw_e               bw;
    logic [15:0]            dwell;
  } loop_state_t;

  // ===========================================================================
  // Functions of the symbol pipelines
  // ===========================================================================

  // saturation to a normalized symbol term, by the bits above the result
  function automatic logic signed [UnitW-1:0] sat_unit(input logic signed [63:0] value);
    if (value[63:UnitW-1] != '0 && value[63:UnitW-1] != '1) begin
      return value[63] ? UnitW'(-131072) : UnitW'(131071);
    end
    return value[UnitW-1:0];
  endfunction

  // ===========================================================================
  // Saturation and restart gear
  // ===========================================================================

  // The clamps test the bits above the result instead of comparing. Every
  // argument is sign-extended to 64 bits at the call.
  function automatic logic signed [ErrW-1:0] sat_err(input logic signed [63:0] value);
    if (value[63:ErrW-1] != '0 && value[63:ErrW-1] != '1) begin
      return value[63] ? ErrW'(-(1 << (ErrW - 1))) : ErrW'((1 << (ErrW - 1)) - 1);
    end
    return value[ErrW-1:0];
  endfunction

  function automatic logic signed [MetricW-1:0] sat_metric(input logic signed [63:0] value);
    if (value[63:MetricW-1] != '0 && value[63:MetricW-1] != '1) begin
      return value[63] ? MetricW'(-(1 << (MetricW - 1))) : MetricW'((1 << (MetricW - 1)) - 1);
    end
    return value[MetricW-1:0];
  endfunction

  // A filter starts as a running mean after a restart: the shift follows the
  // leading one of its fill count up to the filter's own shift.
  localparam int unsigned GearCountW = 15;

  function automatic logic [3:0] gear(input logic [GearCountW-1:0] count, input logic [3:0] shift);
    logic [4:0] pos;
    pos = '0;
    for (int i = 0; i < GearCountW; i++) begin
      if (count[i]) begin
        pos = 5'(i + 1);
      end
    end
    return (pos < 5'(shift)) ? 4'(pos) : shift;
  endfunction

  // position of the leading one
  function automatic logic [3:0] lead16(input logic [15:0] value);
    logic [3:0] pos;
    pos = '0;
    for (int i = 0; i < 16; i++) begin
      if (value[i]) begin
        pos = 4'(i);
      end
    end
    return pos;
  endfunction

  // ===========================================================================
  // Saturating integrator arithmetic
  // ===========================================================================

  localparam int unsigned WideW = IntW + 2;
  localparam logic signed [IntW-1:0] IntMax = {1'b0, {(IntW - 1) {1'b1}}};
  localparam logic signed [IntW-1:0] IntMin = {1'b1, {(IntW - 1) {1'b0}}};

  // The clamps test the bits above the result instead of comparing, so each
  // saturating sum costs one adder.
  function automatic logic signed [IntW-1:0] sat_int(input logic signed [WideW+16-1:0] value);
    if (value[WideW+16-1:IntW-1] != '0 && value[WideW+16-1:IntW-1] != '1) begin
      return value[WideW+16-1] ? IntMin : IntMax;
    end
    return value[IntW-1:0];
  endfunction

  function automatic logic signed [IntW-1:0] add_sat(input logic signed [IntW-1:0] a,
                                                     input logic signed [IntW-1:0] b);
    logic signed [IntW:0] sum;
    sum = (IntW + 1)'(a) + (IntW + 1)'(b);
    if (sum[IntW] != sum[IntW-1]) begin
      return sum[IntW] ? IntMin : IntMax;
    end
    return sum[IntW-1:0];
  endfunction

  // a + (-b) with the negation wrapped at the width, as the smoother and the
  // phase deviation have always formed it
  function automatic logic signed [IntW-1:0] sub_sat(input logic signed [IntW-1:0] a,
                                                     input logic signed [IntW-1:0] b);
    logic signed [IntW:0] diff;
    if (b == IntMin) begin
      return add_sat(a, IntMin);
    end
    diff = (IntW + 1)'(a) - (IntW + 1)'(b);
    if (diff[IntW] != diff[IntW-1]) begin
      return diff[IntW] ? IntMin : IntMax;
    end
    return diff[IntW-1:0];
  endfunction

  function automatic logic signed [PsiW-1:0] sat_psi(input logic signed [IntW-1:0] value);
    if (value[IntW-1:PsiW-1] != '0 && value[IntW-1:PsiW-1] != '1) begin
      return value[IntW-1] ? PsiW'(-(64'sd1 <<< (PsiW - 1))) : PsiW'((64'sd1 <<< (PsiW - 1)) - 1);
    end
    return value[PsiW-1:0];
  endfunction

  function automatic logic is_pll(input loop_mode_e mode);
    return mode == LoopPll || mode == LoopCostas;
  endfunction

endpackage
