// -----------------------------------------------------------------------------
// tb_apb_if.sv : APB4 bench interface
// -----------------------------------------------------------------------------

interface tb_apb_if (
    input logic clk
);
  logic [15:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface
