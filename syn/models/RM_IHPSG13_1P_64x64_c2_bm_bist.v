// -----------------------------------------------------------------------------
// RM_IHPSG13_1P_64x64_c2_bm_bist.v : simulation model of the IHP SRAM macro
// -----------------------------------------------------------------------------

module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [5:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire        A_DLY,
    output reg  [63:0] A_DOUT,
    input  wire [63:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [5:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  reg [63:0] mem[0:63];

  // functional port only, BIST port tied off by the wrapper
  always @(posedge A_CLK) begin
    if (A_MEN && !A_BIST_EN) begin
      if (A_WEN) begin
        mem[A_ADDR] <= (mem[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      end
      if (A_REN) begin
        A_DOUT <= mem[A_ADDR];
      end
    end
  end

endmodule
