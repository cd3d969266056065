// -----------------------------------------------------------------------------
// tg_demod.sv : residual-phase rotation and PM quadrature output
// -----------------------------------------------------------------------------

module tg_demod
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cs_sample_t                 cs_i,
    input chan_cfg_t    [NumChan-1:0] cfg_i,
    input sup_state_e   [NumChan-1:0] state_i,
    input loop_status_t [NumChan-1:0] loop_i,
    input logic         [  TimeW-1:0] time_i,

    output pm_sample_t                  pm_o,
    output sym_iq_t                     sym_o,
    output soft_sym_t                   soft_o,
    output snr_t                        snr_o,
    output demod_status_t [NumChan-1:0] status_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned ResidW = 40;
  localparam int unsigned MulLat = 2;
  localparam int unsigned ProdW = CsW + SinCosW;
  localparam int unsigned RotW = ProdW + 1;
  localparam int unsigned RotShift = SinCosW - 1;
  localparam int unsigned DataLat = SinCosLat;

  typedef struct packed {
    logic                  valid;
    logic [ChanW-1:0]      chan;
    logic                  epoch;
    logic signed [CsW-1:0] re;
    logic signed [CsW-1:0] im;
  } rot_tag_t;

  // ===========================================================================
  // Loop enables
  // ===========================================================================

  logic [NumChan-1:0]             active;
  logic [NumChan-1:0][ResidW-1:0] resid_phase;
  logic                           unused_inputs;

  // suppressed-carrier modes keep the angle at zero, so the Costas loop sees the whole error
  for (genvar c = 0; c < NumChan; c++) begin : g_active
    assign active[c] = cfg_i[c].enable && (cfg_i[c].modulation == ModPm)
                     && (state_i[c] == SupTrack) && (loop_i[c].mode == LoopPll);
  end

  assign unused_inputs = ^{cfg_i, loop_i, time_i};

  // ===========================================================================
  // Input and phase lookup
  // ===========================================================================

  logic                           in_valid_q;
  logic        [       ChanW-1:0] in_chan_q;
  logic                           in_epoch_q;
  logic signed [         CsW-1:0] in_re_q;
  logic signed [         CsW-1:0] in_im_q;
  rot_tag_t                       in_tag;
  logic        [SinCosPhaseW-1:0] phase_q;
  rot_tag_t    [       DataLat:1] data_q;
  logic signed [     SinCosW-1:0] sin_val;
  logic signed [     SinCosW-1:0] cos_val;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      data_q     <= '0;
    end else begin
      in_valid_q <= cs_i.valid;
      data_q     <= {data_q[DataLat-1:1], in_tag};
    end
  end

  always_ff @(posedge clk_i) begin
    in_chan_q  <= cs_i.chan;
    in_epoch_q <= cs_i.epoch;
    in_re_q    <= cs_i.re;
    in_im_q    <= cs_i.im;
    phase_q    <= active[cs_i.chan] ? resid_phase[cs_i.chan][ResidW-1-:SinCosPhaseW] : '0;
  end

  assign in_tag = '{
          valid: in_valid_q,
          chan: in_chan_q,
          epoch: in_epoch_q,
          re: in_re_q,
          im: in_im_q
      };

  tg_sincos u_sincos (
      .clk_i  (clk_i),
      .phase_i(phase_q),
      .sin_o  (sin_val),
      .cos_o  (cos_val)
  );

  // ===========================================================================
  // Rotation by minus the residual phase
  // ===========================================================================

  logic signed [ProdW-1:0] re_cos;
  logic signed [ProdW-1:0] im_sin;
  logic signed [ProdW-1:0] im_cos;
  logic signed [ProdW-1:0] re_sin;
  rot_tag_t    [ MulLat:1] tag_q;

  tg_mul #(
      .AW    (CsW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_re_cos (
      .clk_i(clk_i),
      .a_i  (data_q[DataLat].re),
      .b_i  (cos_val),
      .p_o  (re_cos)
  );

  tg_mul #(
      .AW    (CsW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_im_sin (
      .clk_i(clk_i),
      .a_i  (data_q[DataLat].im),
      .b_i  (sin_val),
      .p_o  (im_sin)
  );

  tg_mul #(
      .AW    (CsW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_im_cos (
      .clk_i(clk_i),
      .a_i  (data_q[DataLat].im),
      .b_i  (cos_val),
      .p_o  (im_cos)
  );

  tg_mul #(
      .AW    (CsW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_re_sin (
      .clk_i(clk_i),
      .a_i  (data_q[DataLat].re),
      .b_i  (sin_val),
      .p_o  (re_sin)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[MulLat-1:1], data_q[DataLat]};
    end
  end

  // ===========================================================================
  // Round and saturate
  // ===========================================================================

  function automatic logic signed [PmW-1:0] round_sat(logic signed [RotW-1:0] value);
    logic signed [RotW-1:0] scaled;
    scaled = (value + RotW'(1 << (RotShift - 1))) >>> RotShift;
    if (scaled > RotW'(2 ** (PmW - 1) - 1)) begin
      return {1'b0, {(PmW - 1) {1'b1}}};
    end else if (scaled < -RotW'(2 ** (PmW - 1))) begin
      return {1'b1, {(PmW - 1) {1'b0}}};
    end
    return scaled[PmW-1:0];
  endfunction

  logic                    out_valid_q;
  logic        [ChanW-1:0] out_chan_q;
  logic                    out_epoch_q;
  logic signed [  PmW-1:0] out_re_q;
  logic signed [  PmW-1:0] out_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_chan_q  <= '0;
      out_epoch_q <= 1'b0;
    end else begin
      out_valid_q <= tag_q[MulLat].valid;
      out_chan_q  <= tag_q[MulLat].chan;
      out_epoch_q <= tag_q[MulLat].epoch && tag_q[MulLat].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    out_re_q <= round_sat(RotW'(re_cos) + RotW'(im_sin));
    out_im_q <= round_sat(RotW'(im_cos) - RotW'(re_sin));
  end

  // ===========================================================================
  // Residual-phase loop
  // ===========================================================================

  tg_demod_resid #(
      .PhaseW(ResidW)
  ) u_resid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .active_i(active),
      .valid_i (out_valid_q),
      .chan_i  (out_chan_q),
      .re_i    (out_re_q),
      .im_i    (out_im_q),
      .phase_o (resid_phase)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign pm_o.valid = out_valid_q;
  assign pm_o.chan  = out_chan_q;
  assign pm_o.epoch = out_epoch_q;
  assign pm_o.value = out_im_q;

  // symbol path not built
  assign sym_o      = '0;
  assign soft_o     = '0;
  assign snr_o      = '0;
  assign status_o   = '0;

  `TG_ASSERT_KNOWN(a_pm_valid_known, pm_o.valid)
  `TG_ASSERT_IMPL(a_epoch_with_valid, pm_o.epoch, pm_o.valid)
  `TG_ASSERT_NEXT(a_suppressed_no_rotation, cs_i.valid && !active[cs_i.chan], phase_q == '0)

endmodule
