// -----------------------------------------------------------------------------
// tg_top.sv : four-channel TT&C receiver top level
// -----------------------------------------------------------------------------

module tg_top
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [AdcW-1:0] adc_data_i,
    input  logic            adc_or_i,
    output logic [DacW-1:0] agc_dac_o,

    input  logic        pps_i,
    output logic [31:0] dds_word_o,
    output logic        dds_valid_o,

    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    output logic irq_o,

    output logic [WordW-1:0] axis_tdata_o,
    output logic             axis_tvalid_o,
    input  logic             axis_tready_i,
    output logic             axis_tlast_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n;

  tg_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  global_cfg_t                                  gcfg;
  chan_cfg_t     [ NumChan-1:0]                 ccfg;
  front_status_t                                front_status;
  chan_status_t  [ NumChan-1:0]                 chan_status;
  meas_status_t                                 meas_status;
  out_status_t                                  out_status;

  bb_sample_t                                   bb;
  cs_sample_t                                   cs;
  acq_sample_t                                  acq;
  loop_sample_t                                 loop_smp;
  nco_update_t                                  nco;
  power_law_e    [ NumChan-1:0]                 power_law;
  logic          [ NumChan-1:0]                 chan_enable;
  logic                                         epoch_req;
  logic          [ NumChan-1:0][CarrPhaseW-1:0] epoch_phase;
  logic                                         epoch_phase_valid;

  rec_word_t                                    meas_rec;
  soft_sym_t                                    soft_sym;
  event_t        [NumEvSrc-1:0]                 events;
  logic          [   TimeW-1:0]                 time_now;
  logic                                         overflow;

  for (genvar c = 0; c < NumChan; c++) begin : g_enable
    assign chan_enable[c] = ccfg[c].enable;
  end

  // ===========================================================================
  // Units
  // ===========================================================================

  tg_front u_front (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .adc_data_i(adc_data_i),
      .adc_or_i  (adc_or_i),
      .cfg_i     (gcfg.front),
      .bb_o      (bb),
      .agc_dac_o (agc_dac_o),
      .status_o  (front_status)
  );

  tg_chan u_chan (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .bb_i               (bb),
      .nco_i              (nco),
      .chan_enable_i      (chan_enable),
      .epoch_req_i        (epoch_req),
      .power_law_i        (power_law),
      .cs_o               (cs),
      .acq_o              (acq),
      .loop_o             (loop_smp),
      .epoch_phase_o      (epoch_phase),
      .epoch_phase_valid_o(epoch_phase_valid)
  );

  tg_core u_core (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cs_i               (cs),
      .acq_i              (acq),
      .loop_i             (loop_smp),
      .epoch_phase_i      (epoch_phase),
      .epoch_phase_valid_i(epoch_phase_valid),
      .pps_i              (pps_i),
      .meas_cfg_i         (gcfg.meas),
      .cfg_i              (ccfg),
      .agc_word_i         (front_status.agc_word),
      .nco_o              (nco),
      .power_law_o        (power_law),
      .epoch_req_o        (epoch_req),
      .dds_word_o         (dds_word_o),
      .dds_valid_o        (dds_valid_o),
      .meas_rec_o         (meas_rec),
      .soft_o             (soft_sym),
      .event_o            (events),
      .chan_status_o      (chan_status),
      .meas_status_o      (meas_status),
      .time_o             (time_now)
  );

  tg_csr u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .paddr_i       (apb_paddr_i),
      .psel_i        (apb_psel_i),
      .penable_i     (apb_penable_i),
      .pwrite_i      (apb_pwrite_i),
      .pwdata_i      (apb_pwdata_i),
      .pstrb_i       (apb_pstrb_i),
      .pprot_i       (apb_pprot_i),
      .prdata_o      (apb_prdata_o),
      .pready_o      (apb_pready_o),
      .pslverr_o     (apb_pslverr_o),
      .tick_valid_i  (loop_smp.valid),
      .tick_chan_i   (loop_smp.chan),
      .front_status_i(front_status),
      .chan_status_i (chan_status),
      .meas_status_i (meas_status),
      .out_status_i  (out_status),
      .event_i       (events),
      .overflow_i    (overflow),
      .gcfg_o        (gcfg),
      .cfg_o         (ccfg),
      .irq_o         (irq_o)
  );

  tg_out u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (gcfg.out),
      .meas_rec_i   (meas_rec),
      .soft_i       (soft_sym),
      .event_i      (events),
      .time_i       (time_now),
      .axis_tdata_o (axis_tdata_o),
      .axis_tvalid_o(axis_tvalid_o),
      .axis_tready_i(axis_tready_i),
      .axis_tlast_o (axis_tlast_o),
      .status_o     (out_status),
      .overflow_o   (overflow)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_pready_low_in_reset, !rst_n |=> !apb_pready_o, clk_i, 1'b1)
  `TG_ASSERT(a_tvalid_low_in_reset, !rst_n |=> !axis_tvalid_o, clk_i, 1'b1)
  `TG_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_n)
  `TG_ASSERT_KNOWN(a_tvalid_known, axis_tvalid_o, clk_i, rst_n)

endmodule
