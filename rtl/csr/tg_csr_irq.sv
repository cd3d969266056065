// -----------------------------------------------------------------------------
// tg_csr_irq.sv : interrupt status, enable and request
// -----------------------------------------------------------------------------

module tg_csr_irq
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input event_t [NumEvSrc-1:0] event_i,
    input logic                  overflow_i,

    input logic [NumIrq-1:0] clear_i,
    input logic              enable_write_i,
    input logic [NumIrq-1:0] enable_i,

    output logic [NumIrq-1:0] status_o,
    output logic [NumIrq-1:0] enable_o,
    output logic              irq_o
);

  `include "tg_assert.svh"

  logic [NumIrq-1:0] set;
  logic [NumIrq-1:0] status_q;
  logic [NumIrq-1:0] status_d;
  logic [NumIrq-1:0] enable_q;
  logic [NumIrq-1:0] enable_d;
  logic              irq_q;

  // ===========================================================================
  // Event to interrupt map
  // ===========================================================================

  always_comb begin
    set              = '0;
    set[IrqOverflow] = overflow_i;
    for (int s = 0; s < NumEvSrc; s++) begin
      if (event_i[s].valid) begin
        case (event_i[s].code)
          EvState:                                 set[IrqState] = 1'b1;
          EvLockLoss:                              set[IrqLockLoss] = 1'b1;
          EvFalseLock:                             set[IrqFalseLock] = 1'b1;
          EvSlip:                                  set[IrqSlip] = 1'b1;
          EvAcqTimeout:                            set[IrqAcqTimeout] = 1'b1;
          EvPpsMissing, EvPpsEarly, EvPpsRestored: set[IrqPps] = 1'b1;
          EvDetect:                                set[IrqDetect] = 1'b1;
          default:                                 ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Status and enable
  // ===========================================================================

  // a new event wins over a clear in the same cycle
  assign status_d = (status_q & ~clear_i) | set;
  assign enable_d = enable_write_i ? enable_i : enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      enable_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_d;
      enable_q <= enable_d;
      irq_q    <= |(status_d & enable_d);
    end
  end

  assign status_o = status_q;
  assign enable_o = enable_q;
  assign irq_o    = irq_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_irq_matches, irq_q == |(status_q & enable_q))
  `TG_ASSERT_NEXT(a_set_sticks, |set, (status_q & $past(set)) == $past(set))
  `TG_ASSERT_KNOWN(a_irq_known, irq_q)

endmodule
