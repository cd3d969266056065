// -----------------------------------------------------------------------------
// tg_meas.sv : time base, epochs, records and DDS word
// -----------------------------------------------------------------------------

module tg_meas
  import tg_pkg::*;
#(
    // nominal PPS interval in cycles, fs rounded down
    parameter int unsigned PpsPeriod = 93_333_333
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                       pps_i,
    input meas_cfg_t                                  cfg_i,
    input chan_cfg_t    [NumChan-1:0]                 chan_cfg_i,
    input loop_status_t [NumChan-1:0]                 loop_i,
    input sup_state_e   [NumChan-1:0]                 state_i,
    input rng_result_t                                rng_i,
    input snr_t                                       snr_i,
    input logic         [   DacW-1:0]                 agc_word_i,
    input logic         [NumChan-1:0][CarrPhaseW-1:0] epoch_phase_i,
    input logic                                       epoch_phase_valid_i,

    output logic                     epoch_req_o,
    output logic         [TimeW-1:0] time_o,
    output logic         [TimeW-1:0] epoch_time_o,
    output logic         [     31:0] dds_word_o,
    output logic                     dds_valid_o,
    output rec_word_t                rec_o,
    output event_t                   event_o,
    output meas_status_t             status_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Sample counter
  // ===========================================================================

  // The count holds at the first edge out of reset, where ADC sample 0 is
  // registered, so that it reads n in the cycle after sample n is taken.
  logic [TimeW-1:0] time_q;
  logic             started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q    <= '0;
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      if (started_q) begin
        time_q <= time_q + TimeW'(1);
      end
    end
  end

  // ===========================================================================
  // PPS
  // ===========================================================================

  logic        pps_restart;
  logic        pps_valid;
  logic [31:0] pps_since;
  logic [15:0] pps_missing;
  logic [15:0] pps_early;

  tg_meas_pps #(
      .PpsPeriod(PpsPeriod)
  ) u_pps (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pps_i      (pps_i),
      .enable_i   (cfg_i.pps_enable),
      .tolerance_i(cfg_i.pps_tolerance),
      .restart_o  (pps_restart),
      .valid_o    (pps_valid),
      .since_o    (pps_since),
      .missing_o  (pps_missing),
      .early_o    (pps_early),
      .event_o    (event_o)
  );

  // ===========================================================================
  // Epochs
  // ===========================================================================

  logic             epoch;
  logic [TimeW-1:0] epoch_time;
  logic [      7:0] epoch_index;
  logic             epoch_free;

  tg_meas_sched u_sched (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .time_i      (time_q),
      .step_i      (cfg_i.epoch_step),
      .count_i     (cfg_i.epoch_count),
      .pps_enable_i(cfg_i.pps_enable),
      .pps_valid_i (pps_valid),
      .restart_i   (pps_restart),
      .epoch_o     (epoch),
      .epoch_time_o(epoch_time),
      .index_o     (epoch_index),
      .free_o      (epoch_free)
  );

  // ===========================================================================
  // Records
  // ===========================================================================

  tg_meas_rec u_rec (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .epoch_i            (epoch),
      .epoch_time_i       (epoch_time),
      .index_i            (epoch_index),
      .free_i             (epoch_free),
      .pps_since_i        (pps_since),
      .chan_cfg_i         (chan_cfg_i),
      .loop_i             (loop_i),
      .state_i            (state_i),
      .rng_i              (rng_i),
      .snr_i              (snr_i),
      .agc_word_i         (agc_word_i),
      .epoch_phase_i      (epoch_phase_i),
      .epoch_phase_valid_i(epoch_phase_valid_i),
      .rec_o              (rec_o)
  );

  // ===========================================================================
  // DDS word
  // ===========================================================================

  tg_meas_dds u_dds (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .time_i    (time_q[31:0]),
      .loop_i    (loop_i),
      .dds_chan_i(cfg_i.dds_chan),
      .scale_i   (cfg_i.dds_scale),
      .word_o    (dds_word_o),
      .valid_o   (dds_valid_o)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign time_o                = time_q;
  assign epoch_req_o           = epoch;
  assign epoch_time_o          = epoch_time;
  assign status_o.pps_valid    = pps_valid;
  assign status_o.pps_missing  = pps_missing;
  assign status_o.pps_early    = pps_early;
  assign status_o.sample_count = time_q;

  `TG_ASSERT_KNOWN(a_time_known, time_o)
  `TG_ASSERT_IMPL(a_epoch_time, epoch_req_o, epoch_time_o == time_o)

endmodule
