// -----------------------------------------------------------------------------
// tg_demod.sv : residual-phase rotation and telemetry symbol path
// -----------------------------------------------------------------------------

module tg_demod
  import tg_pkg::*;
  import tg_demod_pkg::*;
  import tg_math_pkg::*;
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

  assign unused_inputs = ^loop_i;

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

  // Each product takes its sample component from its own register, loaded in
  // step with the last tag stage, so synthesis keeps the operand registers of
  // the four multipliers apart.
  logic signed [1:0][CsW-1:0] rot_re_q;
  logic signed [1:0][CsW-1:0] rot_im_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    rot_re_q <= {2{data_q[DataLat-1].re}};
    rot_im_q <= {2{data_q[DataLat-1].im}};
  end

  tg_mul #(
      .AW    (CsW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_re_cos (
      .clk_i(clk_i),
      .a_i  (rot_re_q[0]),
      .b_i  (cos_val),
      .p_o  (re_cos)
  );

  tg_mul #(
      .AW    (CsW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_im_sin (
      .clk_i(clk_i),
      .a_i  (rot_im_q[0]),
      .b_i  (sin_val),
      .p_o  (im_sin)
  );

  tg_mul #(
      .AW    (CsW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_im_cos (
      .clk_i(clk_i),
      .a_i  (rot_im_q[1]),
      .b_i  (cos_val),
      .p_o  (im_cos)
  );

  tg_mul #(
      .AW    (CsW),
      .BW    (SinCosW),
      .Stages(MulLat)
  ) u_mul_re_sin (
      .clk_i(clk_i),
      .a_i  (rot_re_q[1]),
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

  localparam logic signed [RotW-1:0] RotRound = RotW'(1 << (RotShift - 1));

  logic signed [RotW-1:0] rot_re;
  logic signed [RotW-1:0] rot_im;

  assign rot_re = (RotW'(re_cos) + RotW'(im_sin) + RotRound) >>> RotShift;
  assign rot_im = (RotW'(im_cos) - RotW'(re_sin) + RotRound) >>> RotShift;

  logic                                         out_valid_q;
  logic        [        ChanW-1:0]              out_chan_q;
  logic        [      NumChan-1:0]              resid_sel_q;
  logic        [      NumChan-1:0]              out_sel;
  logic        [SubcSelCopies-1:0][NumChan-1:0] subc_sel_q;
  logic                                         out_epoch_q;
  logic signed [          PmW-1:0]              out_re_q;
  logic signed [          PmW-1:0]              out_im_q;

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

  assign out_sel = NumChan'(1) << tag_q[MulLat].chan;

  // The residual-phase loop and the subcarrier NCO read the channel from
  // one-hot copies of the output channel, each kept apart by the flow, so
  // no register drives their per-channel selects alone.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resid_sel_q <= NumChan'(1);
    end else begin
      resid_sel_q <= out_sel;
    end
  end

  for (genvar k = 0; k < SubcSelCopies; k++) begin : g_subc_sel
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        subc_sel_q[k] <= NumChan'(1);
      end else begin
        subc_sel_q[k] <= out_sel;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_re_q <= PmW'(sat_full(MathW'(rot_re), PmW));
    out_im_q <= PmW'(sat_full(MathW'(rot_im), PmW));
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
      .sel_i   (resid_sel_q),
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

  // ===========================================================================
  // Telemetry input
  // ===========================================================================

  localparam int unsigned AlignLat = RotLatency + SubcLatency;

  logic        [        1:0][NumChan-1:0] sym_sel;
  tel_sample_t                            subc_tel;
  logic        [NumChan-1:0]              subc_lock;
  tel_sample_t [ AlignLat:1]              cs_delay_q;
  tel_sample_t                            cs_aligned;
  logic        [NumChan-1:0]              tel_suppressed;
  logic        [NumChan-1:0]              tel_subcarrier;
  logic        [NumChan-1:0]              tel_active;
  logic                                   tel_valid_q;
  tel_sample_t                            tel_q;
  logic                                   tel_epoch_q;
  logic        [  ChanW-1:0]              tel_epoch_chan_q;

  for (genvar c = 0; c < NumChan; c++) begin : g_tel
    assign tel_suppressed[c] = cfg_i[c].enable && (cfg_i[c].modulation != ModPm);
    assign tel_subcarrier[c] = cfg_i[c].enable && (cfg_i[c].modulation == ModPm)
                             && cfg_i[c].demod.subcarrier;
    assign tel_active[c] = tel_suppressed[c] || tel_subcarrier[c];
  end

  tg_demod_subc u_subc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .pm_i     (pm_o),
      .sel_i    (subc_sel_q),
      .cfg_i    (cfg_i),
      .sym_i    (sym_o),
      .sym_sel_i(sym_sel),
      .tel_o    (subc_tel),
      .lock_o   (subc_lock)
  );

  // unrotated stream delayed to the subcarrier output
  tel_sample_t cs_tel;

  assign cs_tel = '{
          valid: cs_i.valid,
          chan: cs_i.chan,
          epoch: cs_i.epoch,
          re: cs_i.re,
          im: cs_i.im
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cs_delay_q <= '0;
    end else begin
      cs_delay_q <= {cs_delay_q[AlignLat-1:1], cs_tel};
    end
  end

  assign cs_aligned = cs_delay_q[AlignLat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tel_valid_q      <= 1'b0;
      tel_epoch_q      <= 1'b0;
      tel_epoch_chan_q <= '0;
    end else begin
      tel_valid_q <= (subc_tel.valid && tel_subcarrier[subc_tel.chan])
                   || (cs_aligned.valid && tel_suppressed[cs_aligned.chan]);
      tel_epoch_q <= cs_aligned.valid && cs_aligned.epoch;
      tel_epoch_chan_q <= cs_aligned.chan;
    end
  end

  always_ff @(posedge clk_i) begin
    tel_q <= (subc_tel.valid && tel_subcarrier[subc_tel.chan]) ? subc_tel : cs_aligned;
  end

  // ===========================================================================
  // Symbol synchronizer and UQPSK Q arm
  // ===========================================================================

  tel_sample_t                             sync_tel;
  sym_iq_t                                 sym;
  logic        [NumChan-1:0]               timing_lock;
  logic        [NumChan-1:0][SymRateW-1:0] sym_rate;
  qsym_t                                   qsym;
  logic        [NumChan-1:0][   QPosW-1:0] q_offset;

  for (genvar c = 0; c < NumChan; c++) begin : g_rate
    assign sym_rate[c] = cfg_i[c].demod.sym_rate;
  end

  always_comb begin
    sync_tel       = tel_q;
    sync_tel.valid = tel_valid_q;
  end

  tg_demod_sync u_sync (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tel_i   (sync_tel),
      .active_i(tel_active),
      .rate_i  (sym_rate),
      .time_i  (time_i),
      .sym_o   (sym),
      .sym_sel_o(sym_sel),
      .lock_o  (timing_lock)
  );

  tg_demod_qarm u_qarm (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .sym_i   (sym),
      .cfg_i   (cfg_i),
      .state_i (state_i),
      .qsym_o  (qsym),
      .offset_o(q_offset)
  );

  assign sym_o = sym;

  // ===========================================================================
  // Soft symbols and symbol SNR
  // ===========================================================================

  localparam int unsigned EpochLat = SyncLatency;

  logic [NumChan-1:0][SymIqW-1:0] amp;
  logic [ EpochLat:1]             epoch_delay_q;
  logic [ EpochLat:1][ ChanW-1:0] epoch_chan_delay_q;

  // the epoch reaches the SNR estimate with the symbols of its sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_delay_q      <= '0;
      epoch_chan_delay_q <= '0;
    end else begin
      epoch_delay_q      <= {epoch_delay_q[EpochLat-1:1], tel_epoch_q};
      epoch_chan_delay_q <= {epoch_chan_delay_q[EpochLat-1:1], tel_epoch_chan_q};
    end
  end

  tg_demod_soft u_soft (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sym_i (sym),
      .qsym_i(qsym),
      .cfg_i (cfg_i),
      .amp_i (amp),
      .soft_o(soft_o)
  );

  tg_demod_snr u_snr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sym_i       (sym),
      .epoch_i     (epoch_delay_q[EpochLat]),
      .epoch_chan_i(epoch_chan_delay_q[EpochLat]),
      .cfg_i       (cfg_i),
      .state_i     (state_i),
      .amp_o       (amp),
      .snr_o       (snr_o)
  );

  // ===========================================================================
  // Telemetry status
  // ===========================================================================

  for (genvar c = 0; c < NumChan; c++) begin : g_status
    assign status_o[c] = '{
            timing_lock: timing_lock[c],
            sc_lock: subc_lock[c],
            amp: amp[c],
            q_offset: q_offset[c]
        };
  end

  `TG_ASSERT_KNOWN(a_pm_valid_known, pm_o.valid)
  `TG_ASSERT(a_rot_copies,
             rot_re_q == {2{data_q[DataLat].re}} && rot_im_q == {2{data_q[DataLat].im}})
  `TG_ASSERT_IMPL(a_epoch_with_valid, pm_o.epoch, pm_o.valid)
  `TG_ASSERT_NEXT(a_suppressed_no_rotation, cs_i.valid && !active[cs_i.chan], phase_q == '0)
  `TG_ASSERT_IMPL(a_subc_aligned, subc_tel.valid,
                  cs_aligned.valid && (cs_aligned.chan == subc_tel.chan))

endmodule
