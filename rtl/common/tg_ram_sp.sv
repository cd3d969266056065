// -----------------------------------------------------------------------------
// tg_ram_sp.sv : single-port RAM wrapper
// -----------------------------------------------------------------------------

module tg_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  `include "tg_assert.svh"

  logic [Width-1:0] array_rdata;
  logic [Width-1:0] rdata_q;

  // ===========================================================================
  // Storage
  // ===========================================================================

`ifdef TG_IHP_SRAM
  if (Depth == 4096 && Width == 32) begin : g_macro_4096x32
    for (genvar half = 0; half < 2; half++) begin : g_half
      RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (req_i & we_i),
          .A_REN      (req_i & ~we_i),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata_i[half*16+:16]),
          .A_DLY      (1'b1),
          .A_DOUT     (array_rdata[half*16+:16]),
          .A_BM       ({16{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end
  end else if (Depth == 2048 && Width == 64) begin : g_macro_2048x64
    RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i & we_i),
        .A_REN      (req_i & ~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (array_rdata),
        .A_BM       ({64{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 64 && Width == 64) begin : g_macro_64x64
    RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i & we_i),
        .A_REN      (req_i & ~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (array_rdata),
        .A_BM       ({64{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else begin : g_flops
    `TG_ASSERT_INIT(a_small_array, Depth * Width <= 4096)
    logic [Width-1:0] mem_q  [Depth];
    logic [Width-1:0] read_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        read_q <= mem_q[addr_i];
      end
    end

    assign array_rdata = read_q;
  end
`else
  begin : g_model
    logic [Width-1:0] mem_q  [Depth];
    logic [Width-1:0] read_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        read_q <= mem_q[addr_i];
      end
    end

    assign array_rdata = read_q;
  end
`endif

  // ===========================================================================
  // Output register
  // ===========================================================================

  // The macro's clock-to-output uses most of the period, so read data is
  // registered here before any logic sees it.
  always_ff @(posedge clk_i) begin
    rdata_q <= array_rdata;
  end

  assign rdata_o = rdata_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(a_req_known, req_i)
  `TG_ASSERT_IMPL(a_we_known, req_i, !$isunknown(we_i))
  `TG_ASSERT_IMPL(a_addr_in_range, req_i, !$isunknown(addr_i) && (32'(addr_i) < Depth))

endmodule
