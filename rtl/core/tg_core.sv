// -----------------------------------------------------------------------------
// tg_core.sv : channel back end, acquisition to measurement records
// -----------------------------------------------------------------------------

module tg_core
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cs_sample_t                                 cs_i,
    input acq_sample_t                                acq_i,
    input loop_sample_t                               loop_i,
    input logic         [NumChan-1:0][CarrPhaseW-1:0] epoch_phase_i,
    input logic                                       epoch_phase_valid_i,
    input logic                                       pps_i,

    input meas_cfg_t               meas_cfg_i,
    input chan_cfg_t [NumChan-1:0] cfg_i,
    input logic      [   DacW-1:0] agc_word_i,

    output nco_update_t                 nco_o,
    output power_law_e   [ NumChan-1:0] power_law_o,
    output logic                        epoch_req_o,
    output logic         [        31:0] dds_word_o,
    output logic                        dds_valid_o,
    output rec_word_t                   meas_rec_o,
    output soft_sym_t                   soft_o,
    output event_t       [NumEvSrc-1:0] event_o,
    output chan_status_t [ NumChan-1:0] chan_status_o,
    output meas_status_t                meas_status_o,
    output logic         [   TimeW-1:0] time_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  acq_req_t      [NumChan-1:0]       acq_req;
  claim_t        [NumChan-1:0]       claim;
  logic          [NumChan-1:0]       acq_grant;
  acq_result_t                       acq_result;
  loop_cmd_t     [NumChan-1:0]       loop_cmd;
  loop_status_t  [NumChan-1:0]       loop_status;
  loop_status_t  [NumChan-1:0]       loop_report;
  sup_state_e    [NumChan-1:0]       sup_state;
  logic          [NumChan-1:0][15:0] slips;
  logic          [NumChan-1:0][15:0] false_locks;
  logic          [NumChan-1:0][15:0] looks;
  pm_sample_t                        pm;
  sym_iq_t                           sym_iq;
  demod_status_t [NumChan-1:0]       demod_status;
  snr_t                              snr;
  rng_result_t                       rng_result;
  logic          [  TimeW-1:0]       epoch_time;

  // ===========================================================================
  // Acquisition, loops and supervisor
  // ===========================================================================

  tg_acq u_acq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .acq_i   (acq_i),
      .cfg_i   (cfg_i),
      .req_i   (acq_req),
      .claim_i (claim),
      .time_i  (time_o),
      .grant_o (acq_grant),
      .looks_o (looks),
      .result_o(acq_result),
      .event_o (event_o[EvSrcAcq])
  );

  tg_cloop u_cloop (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .loop_i  (loop_i),
      .sym_i   (sym_iq),
      .demod_i (demod_status),
      .cfg_i   (cfg_i),
      .cmd_i   (loop_cmd),
      .time_i  (time_o),
      .nco_o   (nco_o),
      .status_o(loop_status)
  );

  tg_sup u_sup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cs_i         (cs_i),
      .tick_valid_i (loop_i.valid),
      .tick_chan_i  (loop_i.chan),
      .cfg_i        (cfg_i),
      .loop_i       (loop_status),
      .demod_i      (demod_status),
      .acq_grant_i  (acq_grant),
      .acq_i        (acq_result),
      .time_i       (time_o),
      .cmd_o        (loop_cmd),
      .acq_req_o    (acq_req),
      .claim_o      (claim),
      .power_law_o  (power_law_o),
      .state_o      (sup_state),
      .slips_o      (slips),
      .false_locks_o(false_locks),
      .event_o      (event_o[EvSrcSup])
  );

  // ===========================================================================
  // Demodulation, ranging and measurement
  // ===========================================================================

  tg_demod u_demod (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cs_i   (cs_i),
      .cfg_i  (cfg_i),
      .state_i(sup_state),
      .loop_i (loop_status),
      .time_i (time_o),
      .pm_o   (pm),
      .sym_o  (sym_iq),
      .soft_o (soft_o),
      .snr_o  (snr),
      .status_o(demod_status)
  );

  tg_rng u_rng (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pm_i        (pm),
      .cfg_i       (cfg_i),
      .loop_i      (loop_status),
      .epoch_time_i(epoch_time),
      .result_o    (rng_result)
  );

  tg_meas u_meas (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .pps_i              (pps_i),
      .cfg_i              (meas_cfg_i),
      .chan_cfg_i         (cfg_i),
      .loop_i             (loop_report),
      .state_i            (sup_state),
      .rng_i              (rng_result),
      .snr_i              (snr),
      .agc_word_i         (agc_word_i),
      .epoch_phase_i      (epoch_phase_i),
      .epoch_phase_valid_i(epoch_phase_valid_i),
      .epoch_req_o        (epoch_req_o),
      .time_o             (time_o),
      .epoch_time_o       (epoch_time),
      .dds_word_o         (dds_word_o),
      .dds_valid_o        (dds_valid_o),
      .rec_o              (meas_rec_o),
      .event_o            (event_o[EvSrcMeas]),
      .status_o           (meas_status_o)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  // The lock indicators of tg_cloop run in every loop mode, so they can read
  // locked while the NCO is held in SEARCH. The lock bits are therefore
  // passed on only in PULL_IN, TRACK and COAST.
  for (genvar c = 0; c < NumChan; c++) begin : g_report
    logic loop_runs;

    assign loop_runs = sup_state[c] inside {SupPullIn, SupTrack, SupCoast};

    always_comb begin
      loop_report[c]            = loop_status[c];
      loop_report[c].freq_lock  = loop_status[c].freq_lock && loop_runs;
      loop_report[c].phase_lock = loop_status[c].phase_lock && loop_runs;
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_status
    assign chan_status_o[c].state       = sup_state[c];
    assign chan_status_o[c].loop        = loop_report[c];
    assign chan_status_o[c].slips       = slips[c];
    assign chan_status_o[c].false_locks = false_locks[c];
    assign chan_status_o[c].looks       = looks[c];
  end

  `TG_ASSERT_ONEHOT0(a_one_grant, acq_grant)

endmodule
