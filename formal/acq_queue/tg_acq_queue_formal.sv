// -----------------------------------------------------------------------------
// tg_acq_queue_formal.sv : queue wait bound, formal wrapper
// -----------------------------------------------------------------------------

module tg_acq_queue_formal
  import tg_pkg::*;
(
    input logic               clk_i,
    input logic [NumChan-1:0] pending_i,
    input logic [NumChan-1:0] reacq_i,
    input logic               done_i
);

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic [NumChan-1:0] grant;
  logic               start;
  logic [NumChan-1:0] waiting;

  tg_acq_queue u_queue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .pending_i(pending_i),
      .reacq_i  (reacq_i),
      .done_i   (done_i),
      .grant_o  (grant),
      .start_o  (start),
      .waiting_o(waiting)
  );

  // ===========================================================================
  // Observers
  // ===========================================================================

  logic [NumChan-1:0][2:0] overtaken_q;
  logic                    idle_waiting_q;
  logic [NumChan-1:0]      waiting_q;
  logic [        1:0]      since_done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      overtaken_q    <= '0;
      idle_waiting_q <= 1'b0;
      waiting_q      <= '0;
      since_done_q   <= 2'd3;
    end else begin
      if (done_i && (grant != '0)) begin
        since_done_q <= '0;
      end else if (since_done_q != 2'd3) begin
        since_done_q <= since_done_q + 1'b1;
      end
      for (int c = 0; c < NumChan; c++) begin
        if (!waiting[c]) begin
          overtaken_q[c] <= '0;
        end else if (start && !grant[c] && waiting_q[c] && (overtaken_q[c] != '1)) begin
          overtaken_q[c] <= overtaken_q[c] + 1'b1;
        end
      end
      idle_waiting_q <= (grant == '0) && (|waiting) && (since_done_q >= 2'd2);
      waiting_q      <= waiting;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // a grant counts against every channel that waited when it was made
  for (genvar c = 0; c < NumChan; c++) begin : gen_bound
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        WaitBound_A : assert (overtaken_q[c] <= 3'(NumChan - 1));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      NoStall_A : assert (!idle_waiting_q || (grant != '0));
      GrantOneHot_A : assert ((grant & (grant - 1'b1)) == '0);
    end
  end

endmodule
