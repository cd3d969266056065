// -----------------------------------------------------------------------------
// tg_sup_fit_div.sv : explained energy of a hypothesis, by long division
// -----------------------------------------------------------------------------

module tg_sup_fit_div #(
    parameter int unsigned NumW = 68,
    parameter int unsigned DenW = 30,
    parameter int unsigned QuoW = 40
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            start_i,
    input logic [NumW-1:0] num_i,
    input logic [DenW-1:0] den_i,

    output logic            busy_o,
    output logic            done_o,
    output logic [QuoW-1:0] quo_o
);

  `include "tg_assert.svh"

  // One quotient bit per cycle, the remainder compared with the divisor by
  // one subtraction.
  localparam int unsigned RemW = DenW + 1;
  localparam int unsigned CountW = $clog2(QuoW + 1);

  // the remainder stays below the divisor, so its top bit is clear
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  RemW-1:0] rem_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  QuoW-1:0] low_q;
  logic [  DenW-1:0] den_q;
  logic [CountW-1:0] count_q;
  logic              busy_q;
  logic [  RemW-1:0] shifted;
  logic [    RemW:0] trial;

  assign shifted = {rem_q[RemW-2:0], low_q[QuoW-1]};
  assign trial   = {1'b0, shifted} - {2'b00, den_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_o  <= 1'b0;
      count_q <= '0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        busy_q  <= 1'b1;
        count_q <= CountW'(QuoW);
      end else if (busy_q) begin
        count_q <= count_q - 1'b1;
        if (count_q == CountW'(1)) begin
          busy_q <= 1'b0;
          done_o <= 1'b1;
        end
      end
    end
  end

  // A quotient above its width saturates. The high part of the dividend is
  // then at least the divisor, and the bits are forced to one.
  logic over_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rem_q  <= RemW'(num_i >> QuoW);
      low_q  <= num_i[QuoW-1:0];
      den_q  <= den_i;
      over_q <= (num_i >> QuoW) >= NumW'(den_i);
      quo_o  <= '0;
    end else if (busy_q) begin
      low_q <= low_q << 1;
      if (!trial[RemW] || over_q) begin
        rem_q <= trial[RemW-1:0];
        quo_o <= {quo_o[QuoW-2:0], 1'b1};
      end else begin
        rem_q <= shifted;
        quo_o <= {quo_o[QuoW-2:0], 1'b0};
      end
    end
  end

  assign busy_o = busy_q;

  `TG_ASSERT(a_no_restart, !(start_i && busy_q))
  `TG_ASSERT(a_divisor_nonzero, !start_i || den_i != '0)

endmodule
