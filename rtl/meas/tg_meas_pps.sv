// -----------------------------------------------------------------------------
// tg_meas_pps.sv : PPS synchronizer and period check
// -----------------------------------------------------------------------------

module tg_meas_pps
  import tg_pkg::*;
#(
    parameter int unsigned PpsPeriod = 93_333_333
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        pps_i,
    input logic        enable_i,
    input logic [15:0] tolerance_i,

    output logic          restart_o,
    output logic          valid_o,
    output logic   [31:0] since_o,
    output logic   [15:0] missing_o,
    output logic   [15:0] early_o,
    output event_t        event_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned CountW = 32;

  // ===========================================================================
  // Synchronizer and edge
  // ===========================================================================

  logic pps_sync;
  logic pps_prev_q;
  logic rise;

  tg_sync #(
      .Width (1),
      .Stages(2)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pps_i),
      .q_o   (pps_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_prev_q <= 1'b0;
    end else begin
      pps_prev_q <= pps_sync;
    end
  end

  assign rise = pps_sync && !pps_prev_q && enable_i;

  // ===========================================================================
  // Window bounds
  // ===========================================================================

  logic [CountW-1:0] early_below_q;
  logic [CountW-1:0] missing_at_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_below_q <= CountW'(PpsPeriod);
      missing_at_q  <= CountW'(PpsPeriod + 2);
    end else begin
      early_below_q <= CountW'(PpsPeriod) - CountW'(tolerance_i);
      missing_at_q  <= CountW'(PpsPeriod + 2) + CountW'(tolerance_i);
    end
  end

  // ===========================================================================
  // Period check
  // ===========================================================================

  logic [CountW-1:0] since_q;
  logic [CountW-1:0] since_d;
  logic              have_last_q;
  logic              have_last_d;
  logic              valid_q;
  logic              valid_d;
  logic              take_edge;
  logic              missing;
  logic              early;
  logic              good;

  assign missing   = enable_i && have_last_q && (since_q >= missing_at_q);
  assign early     = rise && !missing && have_last_q && (since_q < early_below_q);
  assign good      = rise && !missing && have_last_q && !early;
  assign take_edge = rise && !early;

  always_comb begin
    have_last_d = have_last_q;
    valid_d     = valid_q;

    if (!enable_i) begin
      have_last_d = 1'b0;
      valid_d     = 1'b0;
    end else if (missing) begin
      have_last_d = rise;
      valid_d     = 1'b0;
    end else if (early) begin
      valid_d = 1'b0;
    end else if (good) begin
      valid_d = 1'b1;
    end else if (rise) begin
      have_last_d = 1'b1;
    end

    if (take_edge) begin
      since_d = CountW'(1);
    end else if (&since_q) begin
      since_d = since_q;
    end else begin
      since_d = since_q + CountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q     <= '1;
      have_last_q <= 1'b0;
      valid_q     <= 1'b0;
    end else begin
      since_q     <= since_d;
      have_last_q <= have_last_d;
      valid_q     <= valid_d;
    end
  end

  // ===========================================================================
  // Counters and events
  // ===========================================================================

  logic   [15:0] missing_q;
  logic   [15:0] early_q;
  logic   [15:0] missing_next;
  logic   [15:0] early_next;
  event_t        event_q;

  assign missing_next = (&missing_q) ? missing_q : missing_q + 16'd1;
  assign early_next   = (&early_q) ? early_q : early_q + 16'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missing_q <= '0;
      early_q   <= '0;
      event_q   <= '0;
    end else begin
      event_q.valid <= 1'b0;
      event_q.chan  <= '0;

      if (missing) begin
        missing_q     <= missing_next;
        event_q.valid <= 1'b1;
        event_q.code  <= EvPpsMissing;
        event_q.arg   <= missing_next;
      end else if (early) begin
        early_q       <= early_next;
        event_q.valid <= 1'b1;
        event_q.code  <= EvPpsEarly;
        event_q.arg   <= early_next;
      end else if (good && !valid_q) begin
        event_q.valid <= 1'b1;
        event_q.code  <= EvPpsRestored;
        event_q.arg   <= '0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign restart_o = good;
  assign valid_o   = valid_q;
  assign since_o   = since_q;
  assign missing_o = missing_q;
  assign early_o   = early_q;
  assign event_o   = event_q;

  `TG_ASSERT_ONEHOT0(a_one_decision, {missing, early, good})
  `TG_ASSERT_IMPL(a_restart_enabled, restart_o, enable_i)
  `TG_ASSERT_KNOWN(a_event_known, event_o.valid)

endmodule
