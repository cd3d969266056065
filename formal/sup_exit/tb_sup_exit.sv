// -----------------------------------------------------------------------------
// tb_sup_exit.sv : formal harness for the TRACK exit bound
// -----------------------------------------------------------------------------

module tb_sup_exit
  import tg_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 tick_i,
    input chan_cfg_t            cfg_i,
    input loop_status_t         loop_i,
    input logic                 grant_i,
    input logic                 result_valid_i,
    input acq_result_t          result_i,
    input logic          [63:0] time_i,
    input demod_status_t        demod_i,
    input logic                 band_step_i,
    input logic          [39:0] band_centre_i,
    input logic                 false_lock_i,
    input logic          [ 7:0] fit_code_i,
    input logic          [47:0] fit_step_i,
    input logic          [15:0] event_ack_i,
    input logic                 partner_near_i
);

  // lock_count is free at the start and then held, every other input is free
  logic [7:0] lock_count;

  always_ff @(posedge clk_i) begin
    lock_count <= lock_count;
  end

  chan_cfg_t cfg;

  always_comb begin
    cfg                 = cfg_i;
    cfg.loop.lock_count = lock_count;
  end

  // reset is asserted in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  tg_sup_chan u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tick_i         (tick_i),
      .cfg_i          (cfg),
      .loop_i         (loop_i),
      .grant_i        (grant_i),
      .result_valid_i (result_valid_i),
      .result_i       (result_i),
      .time_i         (time_i),
      .demod_i        (demod_i),
      .band_step_i    (band_step_i),
      .band_centre_i  (band_centre_i),
      .false_lock_i   (false_lock_i),
      .fit_code_i     (fit_code_i),
      .fit_step_i     (fit_step_i),
      .event_ack_i    (event_ack_i),
      .partner_near_i (partner_near_i),
      .event_pending_o(),
      .event_arg_o    (),
      .cmd_o          (),
      .acq_req_o      (),
      .claim_o        (),
      .power_law_o    (),
      .state_o        (),
      .sbt_eligible_o (),
      .slips_o        (),
      .false_locks_o  ()
  );

endmodule
