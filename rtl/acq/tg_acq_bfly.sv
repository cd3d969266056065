// -----------------------------------------------------------------------------
// tg_acq_bfly.sv : radix-2^2 butterfly with twiddle rotation
// -----------------------------------------------------------------------------

module tg_acq_bfly
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // operands from the bank, one word per cycle
    input logic              load_i,
    input logic [       1:0] load_sel_i,
    input logic [2*AcqW-1:0] load_data_i,

    input logic layer1_i,
    input logic layer2_i,

    // twiddle exponent, one cycle ahead of the operand
    input logic [FftLog2N-1:0] exponent_i,
    input logic [         1:0] rotate_sel_i,

    output logic [2*AcqW-1:0] result_o
);

  `include "tg_assert.svh"

  localparam int unsigned L1W = AcqW + 1;
  localparam int unsigned L2W = AcqW + 2;
  localparam int unsigned TwW = 18;
  localparam int unsigned ProdW = L2W + TwW;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned ShiftBits = 18;
  localparam int unsigned QuarterW = FftLog2N - 2;

  typedef struct packed {
    logic signed [AcqW-1:0] re;
    logic signed [AcqW-1:0] im;
  } word_t;

  typedef struct packed {
    logic signed [L1W-1:0] re;
    logic signed [L1W-1:0] im;
  } sum1_t;

  typedef struct packed {
    logic signed [L2W-1:0] re;
    logic signed [L2W-1:0] im;
  } sum2_t;

  // ===========================================================================
  // Operands and butterfly layers
  // ===========================================================================

  word_t [3:0] x_q;
  sum1_t       a_q;
  sum1_t       b_q;
  sum1_t       c_q;
  sum1_t       d_q;
  sum2_t [3:0] y_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      x_q[load_sel_i] <= word_t'(load_data_i);
    end
    if (layer1_i) begin
      a_q.re <= L1W'(x_q[0].re) + L1W'(x_q[2].re);
      a_q.im <= L1W'(x_q[0].im) + L1W'(x_q[2].im);
      b_q.re <= L1W'(x_q[0].re) - L1W'(x_q[2].re);
      b_q.im <= L1W'(x_q[0].im) - L1W'(x_q[2].im);
      c_q.re <= L1W'(x_q[1].re) + L1W'(x_q[3].re);
      c_q.im <= L1W'(x_q[1].im) + L1W'(x_q[3].im);
      d_q.re <= L1W'(x_q[1].re) - L1W'(x_q[3].re);
      d_q.im <= L1W'(x_q[1].im) - L1W'(x_q[3].im);
    end
    if (layer2_i) begin
      y_q[0].re <= L2W'(a_q.re) + L2W'(c_q.re);
      y_q[0].im <= L2W'(a_q.im) + L2W'(c_q.im);
      y_q[1].re <= L2W'(b_q.re) + L2W'(d_q.im);
      y_q[1].im <= L2W'(b_q.im) - L2W'(d_q.re);
      y_q[2].re <= L2W'(a_q.re) - L2W'(c_q.re);
      y_q[2].im <= L2W'(a_q.im) - L2W'(c_q.im);
      y_q[3].re <= L2W'(b_q.re) - L2W'(d_q.im);
      y_q[3].im <= L2W'(b_q.im) + L2W'(d_q.re);
    end
  end

  // ===========================================================================
  // Twiddle lookup
  // ===========================================================================

  logic [       1:0] quadrant_q;
  logic [QuarterW:0] low_index;
  logic [QuarterW:0] high_index;
  logic [      16:0] low_value;
  logic [      16:0] high_value;

  assign low_index  = {1'b0, exponent_i[QuarterW-1:0]};
  assign high_index = (QuarterW + 1)'(1 << QuarterW) - low_index;

  always_ff @(posedge clk_i) begin
    quadrant_q <= exponent_i[FftLog2N-1:QuarterW];
  end

  tg_acq_twiddle u_twiddle_low (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .index_i(low_index),
      .value_o(low_value)
  );

  tg_acq_twiddle u_twiddle_high (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .index_i(high_index),
      .value_o(high_value)
  );

  logic signed [TwW-1:0] cos_val;
  logic signed [TwW-1:0] sin_val;

  always_comb begin
    unique case (quadrant_q)
      2'd0: begin
        cos_val = TwW'(high_value);
        sin_val = TwW'(low_value);
      end
      2'd1: begin
        cos_val = -TwW'(low_value);
        sin_val = TwW'(high_value);
      end
      2'd2: begin
        cos_val = -TwW'(high_value);
        sin_val = -TwW'(low_value);
      end
      default: begin
        cos_val = TwW'(low_value);
        sin_val = -TwW'(high_value);
      end
    endcase
  end

  // ===========================================================================
  // Rotation and scaling
  // ===========================================================================

  logic signed [  L2W-1:0] op_re_q;
  logic signed [  L2W-1:0] op_im_q;
  logic signed [  TwW-1:0] op_cos_q;
  logic signed [  TwW-1:0] op_sin_q;
  logic signed [ProdW-1:0] re_cos_q;
  logic signed [ProdW-1:0] im_sin_q;
  logic signed [ProdW-1:0] im_cos_q;
  logic signed [ProdW-1:0] re_sin_q;
  logic signed [ SumW-1:0] rot_re_q;
  logic signed [ SumW-1:0] rot_im_q;
  word_t                   out_q;

  function automatic logic signed [AcqW-1:0] scale_sat(logic signed [SumW-1:0] value);
    logic signed [SumW-1:0] rounded;
    logic signed [SumW-1:0] shifted;
    logic signed [SumW-1:0] max_val;
    logic signed [SumW-1:0] min_val;
    rounded = value + SumW'(1 << (ShiftBits - 1));
    shifted = rounded >>> ShiftBits;
    max_val = SumW'((1 << (AcqW - 1)) - 1);
    min_val = -SumW'(1 << (AcqW - 1));
    if (shifted > max_val) begin
      return max_val[AcqW-1:0];
    end else if (shifted < min_val) begin
      return min_val[AcqW-1:0];
    end
    return shifted[AcqW-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    op_re_q  <= y_q[rotate_sel_i].re;
    op_im_q  <= y_q[rotate_sel_i].im;
    op_cos_q <= cos_val;
    op_sin_q <= sin_val;

    re_cos_q <= op_re_q * op_cos_q;
    im_sin_q <= op_im_q * op_sin_q;
    im_cos_q <= op_im_q * op_cos_q;
    re_sin_q <= op_re_q * op_sin_q;

    rot_re_q <= SumW'(re_cos_q) + SumW'(im_sin_q);
    rot_im_q <= SumW'(im_cos_q) - SumW'(re_sin_q);

    out_q.re <= scale_sat(rot_re_q);
    out_q.im <= scale_sat(rot_im_q);
  end

  assign result_o = out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(ExponentRange_A, exponent_i < FftLog2N'(3 * FftN / 4))
  `TG_ASSERT_IMPL(LayersApart_A, layer1_i, !layer2_i)

endmodule
