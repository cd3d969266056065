// -----------------------------------------------------------------------------
// tg_demod_recip.sv : shared sequential divider for per-channel gains
// -----------------------------------------------------------------------------

module tg_demod_recip
  import tg_pkg::*;
#(
    parameter int unsigned FactorW  = 9,
    parameter int unsigned ScaleW   = 17,
    parameter int unsigned NumShift = 0,
    parameter int unsigned DenW     = 16,
    parameter int unsigned QuoW     = 17
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumChan-1:0][FactorW-1:0] factor_i,
    input logic [NumChan-1:0][ ScaleW-1:0] scale_i,
    input logic [NumChan-1:0][   DenW-1:0] den_i,

    output logic [NumChan-1:0][QuoW-1:0] quo_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned ProdW = FactorW + ScaleW;
  localparam int unsigned NumW = ProdW + NumShift;
  localparam int unsigned StepW = $clog2(NumW + 1);
  localparam int unsigned RemW = DenW + 1;
  localparam logic [QuoW-1:0] QuoMax = '1;

  typedef enum logic [1:0] {
    DivSelect,
    DivProduct,
    DivLoad,
    DivIterate
  } div_state_e;

  // ===========================================================================
  // Operand selection
  // ===========================================================================

  div_state_e               state_q;
  logic       [  ChanW-1:0] chan_q;
  logic       [  StepW-1:0] step_q;
  logic       [FactorW-1:0] factor_q;
  logic       [ ScaleW-1:0] scale_q;
  logic       [   DenW-1:0] den_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      factor_q <= '0;
      scale_q  <= '0;
      den_q    <= '0;
    end else if (state_q == DivSelect) begin
      factor_q <= factor_i[chan_q];
      scale_q  <= scale_i[chan_q];
      den_q    <= den_i[chan_q];
    end
  end

  // ===========================================================================
  // Numerator product
  // ===========================================================================

  // operands are unsigned, so both get a zero sign bit
  logic signed [ProdW+1:0] product;

  tg_mul #(
      .AW    (FactorW + 1),
      .BW    (ScaleW + 1),
      .Stages(2)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  ({1'b0, factor_q}),
      .b_i  ({1'b0, scale_q}),
      .p_o  (product)
  );

  // ===========================================================================
  // Restoring division, one quotient bit per cycle
  // ===========================================================================

  logic [NumW-1:0] num_q;
  logic [RemW-1:0] rem_q;
  logic [RemW-1:0] trial;
  logic            fits;
  logic [QuoW-1:0] quo_sat;
  logic            last_step;
  logic            product_ready_q;
  logic            unused_product;

  assign unused_product = ^product[ProdW+1:ProdW];

  assign trial          = {rem_q[DenW-1:0], num_q[NumW-1]};
  assign fits           = trial >= {1'b0, den_q};
  assign last_step      = step_q == StepW'(NumW - 1);

  // num_q shifts the quotient in from the bottom as the numerator leaves at the top
  assign quo_sat        = (num_q[NumW-2:0] >> (QuoW - 1)) != '0 ? QuoMax : {num_q[QuoW-2:0], fits};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= DivSelect;
      chan_q          <= '0;
      step_q          <= '0;
      num_q           <= '0;
      rem_q           <= '0;
      product_ready_q <= 1'b0;
    end else begin
      unique case (state_q)
        DivSelect: begin
          state_q <= DivProduct;
        end
        DivProduct: begin
          product_ready_q <= 1'b1;
          if (product_ready_q) begin
            product_ready_q <= 1'b0;
            state_q         <= DivLoad;
          end
        end
        DivLoad: begin
          num_q   <= NumW'(product[ProdW-1:0]) << NumShift;
          rem_q   <= '0;
          step_q  <= '0;
          state_q <= DivIterate;
        end
        DivIterate: begin
          num_q  <= {num_q[NumW-2:0], fits};
          rem_q  <= fits ? trial - {1'b0, den_q} : trial;
          step_q <= step_q + StepW'(1);
          if (last_step) begin
            chan_q  <= chan_q + ChanW'(1);
            state_q <= DivSelect;
          end
        end
        default: begin
          state_q <= DivSelect;
        end
      endcase
    end
  end

  // ===========================================================================
  // Quotient registers
  // ===========================================================================

  for (genvar c = 0; c < NumChan; c++) begin : g_quo
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quo_o[c] <= '0;
      end else if ((state_q == DivIterate) && last_step && (chan_q == ChanW'(c))) begin
        quo_o[c] <= quo_sat;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_INIT(a_widths, (QuoW < NumW) && (FactorW <= 17) && (ScaleW <= 17))

  `TG_ASSERT_KNOWN(a_state_known, state_q)
  `TG_ASSERT_IMPL(a_remainder_below_divisor, state_q == DivIterate && den_q != '0,
                  rem_q < {1'b0, den_q})

endmodule
