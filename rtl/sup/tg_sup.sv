// -----------------------------------------------------------------------------
// tg_sup.sv : channel supervisors, sideband test and event queue
// -----------------------------------------------------------------------------

module tg_sup
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cs_sample_t                  cs_i,
    input logic                        tick_valid_i,
    input logic          [  ChanW-1:0] tick_chan_i,
    input chan_cfg_t     [NumChan-1:0] cfg_i,
    input loop_status_t  [NumChan-1:0] loop_i,
    input demod_status_t [NumChan-1:0] demod_i,
    input logic          [NumChan-1:0] acq_grant_i,
    input acq_result_t                 acq_i,
    input logic          [  TimeW-1:0] time_i,

    output loop_cmd_t  [NumChan-1:0]       cmd_o,
    output acq_req_t   [NumChan-1:0]       acq_req_o,
    output claim_t     [NumChan-1:0]       claim_o,
    output power_law_e [NumChan-1:0]       power_law_o,
    output sup_state_e [NumChan-1:0]       state_o,
    output logic       [NumChan-1:0][15:0] slips_o,
    output logic       [NumChan-1:0][15:0] false_locks_o,
    output event_t                         event_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Sideband test
  // ===========================================================================

  logic        [NumChan-1:0] eligible;
  logic        [NumChan-1:0] false_lock;
  logic        [        7:0] fit_code;
  logic signed [  FreqW-1:0] fit_step;

  tg_sup_sbt u_sbt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cs_i        (cs_i),
      .cfg_i       (cfg_i),
      .eligible_i  (eligible),
      .false_lock_o(false_lock),
      .fit_code_o  (fit_code),
      .fit_step_o  (fit_step)
  );

  // ===========================================================================
  // Channel supervisors
  // ===========================================================================

  logic [NumChan-1:0]                     band_step;
  logic [NumChan-1:0][NcoFreqW-1:0]       band_centre;
  logic [NumChan-1:0][        15:0]       ev_pending;
  logic [NumChan-1:0][        15:0][15:0] ev_arg;
  logic [NumChan-1:0][        15:0]       ev_ack;

  // another enabled channel's nominal within 64 bins (11.4 kHz), the block
  // rate of the wide FLL
  localparam logic [NcoFreqW-1:0] NearWord = NcoFreqW'(64) << 22;

  logic [NumChan-1:0] partner_near_q;

  for (genvar c = 0; c < NumChan; c++) begin : g_near
    logic near;

    always_comb begin
      near = 1'b0;
      for (int j = 0; j < NumChan; j++) begin
        logic signed [NcoFreqW-1:0] gap;
        gap = cfg_i[j].nominal - cfg_i[c].nominal;
        if (j != c && cfg_i[j].enable && (gap < signed'(NearWord)) && (gap > -signed'(NearWord))) begin
          near = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        partner_near_q[c] <= 1'b0;
      end else begin
        partner_near_q[c] <= near;
      end
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    tg_sup_band u_band (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .cfg_i         (cfg_i[c]),
        .power_law_i   (power_law_o[c]),
        .search_i      (state_o[c] == SupSearch),
        .result_valid_i(acq_i.valid && acq_i.chan == ChanW'(c) && acq_i.gen == cfg_i[c].gen),
        .kind_i        (acq_i.kind),
        .freq_i        (acq_i.freq),
        .step_o        (band_step[c]),
        .centre_o      (band_centre[c])
    );

    tg_sup_chan u_chan (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .tick_i         (tick_valid_i && tick_chan_i == ChanW'(c)),
        .cfg_i          (cfg_i[c]),
        .loop_i         (loop_i[c]),
        .grant_i        (acq_grant_i[c]),
        .result_valid_i (acq_i.valid && acq_i.chan == ChanW'(c)),
        .result_i       (acq_i),
        .time_i         (time_i),
        .demod_i        (demod_i[c]),
        .band_step_i    (band_step[c]),
        .band_centre_i  (band_centre[c]),
        .partner_near_i (partner_near_q[c]),
        .false_lock_i   (false_lock[c]),
        .fit_code_i     (fit_code),
        .fit_step_i     (fit_step),
        .event_ack_i    (ev_ack[c]),
        .event_pending_o(ev_pending[c]),
        .event_arg_o    (ev_arg[c]),
        .cmd_o          (cmd_o[c]),
        .acq_req_o      (acq_req_o[c]),
        .claim_o        (claim_o[c]),
        .power_law_o    (power_law_o[c]),
        .state_o        (state_o[c]),
        .sbt_eligible_o (eligible[c]),
        .slips_o        (slips_o[c]),
        .false_locks_o  (false_locks_o[c])
    );
  end

  // ===========================================================================
  // Event queue
  // ===========================================================================

  // Round robin over channels, lowest code first within a channel.
  logic [ChanW-1:0] rr_q;
  logic             pick_valid;
  logic [ChanW-1:0] pick_chan;
  logic [      3:0] pick_code;

  always_comb begin
    pick_valid = 1'b0;
    pick_chan  = '0;
    pick_code  = '0;
    for (int i = NumChan - 1; i >= 0; i--) begin
      logic [ChanW-1:0] c;
      c = rr_q + ChanW'(i);
      if (ev_pending[c] != '0) begin
        pick_valid = 1'b1;
        pick_chan  = c;
      end
    end
    for (int e = 15; e >= 0; e--) begin
      if (ev_pending[pick_chan][e]) begin
        pick_code = 4'(e);
      end
    end
  end

  always_comb begin
    ev_ack = '0;
    if (pick_valid) begin
      ev_ack[pick_chan][pick_code] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q    <= '0;
      event_o <= '0;
    end else begin
      event_o.valid <= pick_valid;
      if (pick_valid) begin
        rr_q         <= pick_chan + 1'b1;
        event_o.chan <= pick_chan;
        event_o.code <= event_e'(pick_code);
        event_o.arg  <= ev_arg[pick_chan][pick_code];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_ONEHOT0(a_one_ack, ev_ack)
  `TG_ASSERT_KNOWN(a_event_known, event_o.valid)
  `TG_ASSERT_KNOWN(a_state_known, state_o)

endmodule
