// -----------------------------------------------------------------------------
// tg_front.sv : ADC front end, quadrature conversion and AGC
// -----------------------------------------------------------------------------

module tg_front
  import tg_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic          [AdcW-1:0] adc_data_i,
    input  logic                     adc_or_i,
    input  front_cfg_t               cfg_i,
    output bb_sample_t               bb_o,
    output logic          [DacW-1:0] agc_dac_o,
    output front_status_t            status_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Port registers
  // ===========================================================================

  // The index register starts at 3 so that sample 0, taken at the first edge
  // out of reset, has index 0 mod 4.
  logic signed [AdcW-1:0] sample_q;
  logic                   or_q;
  logic                   valid_q;
  logic        [     1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      or_q     <= 1'b0;
      valid_q  <= 1'b0;
      phase_q  <= 2'd3;
    end else begin
      sample_q <= adc_data_i;
      or_q     <= adc_or_i;
      valid_q  <= 1'b1;
      phase_q  <= phase_q + 2'd1;
    end
  end

  // ===========================================================================
  // Baseband path
  // ===========================================================================

  tg_front_hb u_hb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .sample_i(sample_q),
      .phase_i (phase_q),
      .valid_i (valid_q),
      .bb_o    (bb_o)
  );

  // ===========================================================================
  // AGC
  // ===========================================================================

  logic [DacW-1:0]    agc_word;
  logic signed [15:0] power_db;

  tg_front_agc u_agc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sample_i  (sample_q),
      .or_i      (or_q),
      .valid_i   (valid_q),
      .cfg_i     (cfg_i),
      .dac_o     (agc_word),
      .power_db_o(power_db)
  );

  assign agc_dac_o = agc_word;

  // ===========================================================================
  // Clip counters
  // ===========================================================================

  logic [31:0] clip_samples;
  logic [15:0] clip_bursts;

  tg_front_clip u_clip (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .or_i     (or_q),
      .valid_i  (valid_q),
      .samples_o(clip_samples),
      .bursts_o (clip_bursts)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  assign status_o.agc_word     = agc_word;
  assign status_o.power_db     = power_db;
  assign status_o.clip_samples = clip_samples;
  assign status_o.clip_bursts  = clip_bursts;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(a_status_known, status_o)
  `TG_ASSERT_NEXT(a_phase_steps, 1'b1, phase_q == $past(phase_q) + 2'd1)
  `TG_ASSERT_IMPL(a_valid_phase, bb_o.valid, phase_q[0])

endmodule
