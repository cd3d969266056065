// -----------------------------------------------------------------------------
// tg_acq_seqdiv.sv : restoring divider, unsigned
// -----------------------------------------------------------------------------

module tg_acq_seqdiv #(
    parameter int unsigned NW = 60,
    parameter int unsigned DW = 38
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          start_i,
    input  logic [NW-1:0] dividend_i,
    input  logic [DW-1:0] divisor_i,
    output logic          done_o,
    output logic [NW-1:0] quotient_o
);

  `include "tg_assert.svh"

  localparam int unsigned CountW = $clog2(NW + 1);

  logic              busy_q;
  logic              done_q;
  logic [CountW-1:0] count_q;
  logic [    DW-1:0] divisor_q;
  logic [    DW-1:0] rem_q;
  logic [    NW-1:0] quot_q;
  logic [      DW:0] shifted;
  // bit DW of a fitting trial is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    DW+1:0] trial;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              fits;

  // one subtraction gives both the fit, from its borrow, and the remainder
  assign shifted = {rem_q[DW-1:0], quot_q[NW-1]};
  assign trial   = {1'b0, shifted} - {2'b00, divisor_q};
  assign fits    = !trial[DW+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q  <= 1'b1;
        count_q <= '0;
      end else if (busy_q) begin
        count_q <= count_q + 1'b1;
        if (count_q == CountW'(NW - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      divisor_q <= divisor_i;
      rem_q     <= '0;
      quot_q    <= dividend_i;
    end else if (busy_q) begin
      rem_q  <= fits ? trial[DW-1:0] : shifted[DW-1:0];
      quot_q <= {quot_q[NW-2:0], fits};
    end
  end

  assign done_o     = done_q;
  assign quotient_o = quot_q;

  `TG_ASSERT_IMPL(StartWhenIdle_A, start_i, !busy_q)
  `TG_ASSERT_IMPL(DivisorNonZero_A, start_i, divisor_i != '0)

endmodule
