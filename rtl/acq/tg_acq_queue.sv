// -----------------------------------------------------------------------------
// tg_acq_queue.sv : look queue with bounded wait
// -----------------------------------------------------------------------------

module tg_acq_queue
  import tg_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [NumChan-1:0] pending_i,
    input  logic [NumChan-1:0] reacq_i,
    input  logic               done_i,
    output logic [NumChan-1:0] grant_o,
    output logic               start_o,
    output logic [NumChan-1:0] waiting_o
);

  `include "tg_assert.svh"

  localparam int unsigned HoldCycles = 2;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);

  // ===========================================================================
  // Waiting and blocking
  // ===========================================================================

  logic [NumChan-1:0]              grant_d;
  logic [NumChan-1:0]              grant_q;
  logic                            start_q;
  logic [NumChan-1:0][  HoldW-1:0] hold_d;
  logic [NumChan-1:0][  HoldW-1:0] hold_q;
  logic [NumChan-1:0][NumChan-1:0] block_d;
  logic [NumChan-1:0][NumChan-1:0] block_q;
  logic [NumChan-1:0]              waiting;
  logic [NumChan-1:0]              eligible;
  logic [NumChan-1:0]              urgent;
  logic [NumChan-1:0]              pick;
  logic                            busy;
  logic                            release_look;
  logic                            can_grant;

  assign busy         = |grant_q;
  // a released channel rejoins the queue before the next grant is made
  assign can_grant    = !busy && (hold_q == '0);
  assign release_look = busy && done_i;

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      waiting[c] = pending_i[c] && !grant_q[c] && (hold_q[c] == '0);
    end
  end

  // a channel granted while another waited stays out until that one is served
  always_comb begin
    for (int x = 0; x < NumChan; x++) begin
      eligible[x] = waiting[x] && !(|(block_q[x] & waiting));
      urgent[x]   = eligible[x] && reacq_i[x];
    end
  end

  // ===========================================================================
  // Pick
  // ===========================================================================

  always_comb begin
    pick = '0;
    if (|urgent) begin
      for (int c = NumChan - 1; c >= 0; c--) begin
        if (urgent[c]) begin
          pick    = '0;
          pick[c] = 1'b1;
        end
      end
    end else begin
      for (int c = NumChan - 1; c >= 0; c--) begin
        if (eligible[c]) begin
          pick    = '0;
          pick[c] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    grant_d = grant_q;
    if (release_look) begin
      grant_d = '0;
    end else if (can_grant) begin
      grant_d = pick;
    end
  end

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      hold_d[c] = (hold_q[c] != '0) ? hold_q[c] - 1'b1 : '0;
      if (release_look && grant_q[c]) begin
        hold_d[c] = HoldW'(HoldCycles);
      end
    end
  end

  always_comb begin
    for (int x = 0; x < NumChan; x++) begin
      for (int c = 0; c < NumChan; c++) begin
        block_d[x][c] = block_q[x][c] && waiting[c];
        if (can_grant && pick[x] && waiting[c] && (x != c)) begin
          block_d[x][c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
      start_q <= 1'b0;
      hold_q  <= '0;
      block_q <= '0;
    end else begin
      grant_q <= grant_d;
      start_q <= can_grant && (|pick);
      hold_q  <= hold_d;
      block_q <= block_d;
    end
  end

  assign grant_o   = grant_q;
  assign start_o   = start_q;
  assign waiting_o = waiting;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // looks of other channels granted during each wait
  logic [NumChan-1:0][2:0] overtaken_q;
  logic                    idle_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overtaken_q    <= '0;
      idle_waiting_q <= 1'b0;
    end else begin
      for (int c = 0; c < NumChan; c++) begin
        if (!waiting[c]) begin
          overtaken_q[c] <= '0;
        end else if (can_grant && (|pick) && !pick[c] && (overtaken_q[c] != '1)) begin
          overtaken_q[c] <= overtaken_q[c] + 1'b1;
        end
      end
      idle_waiting_q <= can_grant && (|waiting);
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : gen_bound
    `TG_ASSERT(WaitBound_A, overtaken_q[c] <= 3'(NumChan - 1))
  end

  `TG_ASSERT_ONEHOT0(GrantOneHot_A, grant_q)
  `TG_ASSERT(NoStall_A, !idle_waiting_q || busy)
  `TG_ASSERT_IMPL(StartGrants_A, start_q, busy)
`endif

endmodule
